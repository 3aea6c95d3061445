// Stimulus, reference model and scoreboard for the non-posted tracker testbench
package npt_tb_pkg;
  import nk_pkg::*;

  `include "nk_tb_report.svh"

  localparam int unsigned TAGS = 256;
  localparam int unsigned TMO_SLOTS = 3;
  localparam int unsigned CPL_TO_STAGE3 = 3;
  localparam int unsigned CPL_TO_FC = 5;
  localparam int unsigned AGE_MAX = 255;
  localparam int unsigned MAX_LANES = 2;
  localparam int unsigned MAX_CHANNELS = 2 * MAX_LANES;

  typedef struct {
    bit valid;
    bit sop;
    bit eop;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    bit bad;
    tlp_hdr_t hdr;
    logic [10:0] payload_dw;
    bit hdr_err;
    err_type_e hdr_err_type;
  } ing_beat_t;

  typedef struct {
    bit valid;
    bit sop;
    bit eop;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    logic [10:0] payload_dw;
    bit bad;
  } fc_beat_t;

  typedef struct packed {
    logic [15:0] req_id;
    logic [PCIE_TAG_W-1:0] tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [12:0] byte_count;
    logic [6:0] lower_addr;
  } tmo_req_t;

  typedef struct {
    bit take;
    logic [HDR_W-1:0] hdr;
    logic [15:0] orig_rid;
    logic [PCIE_TAG_W-1:0] orig_tag;
  } take_t;

  // register accesses of one cycle, by channel (side * lanes + lane)
  typedef struct packed {
    logic [MAX_CHANNELS-1:0] req;
    logic [MAX_CHANNELS-1:0] write;
    logic [MAX_CHANNELS-1:0][CSR_QW_ADDR_W-1:0] addr;
    logic [MAX_CHANNELS-1:0][7:0] strb;
    logic [MAX_CHANNELS-1:0][63:0] wdata;
  } csr_in_t;

  // what the model decided for one completion, for tests that aim at a corner
  typedef enum {
    OUT_FWD,
    OUT_UNEXP,
    OUT_LATE,
    OUT_MISMATCH,
    OUT_HDR_ERR
  } outcome_e;

  typedef struct {
    int unsigned cycle;
    int unsigned tag;
    outcome_e outcome;
    int unsigned lane;
  } outcome_t;

  typedef struct {
    int unsigned cycle;
    int unsigned tag;
    bit [15:0] orig_rid;
    bit [PCIE_TAG_W-1:0] orig_tag;
  } take_log_t;

  typedef struct {
    int unsigned cycle;
    logic [HDR_W-1:0] hdr;
  } tmo_err_log_t;

  typedef struct {
    int unsigned cycle;
    int unsigned lane;
    err_type_e etype;
  } err_log_t;

  function automatic logic [DATA_W-1:0] random_data();
    logic [DATA_W-1:0] data;
    for (int i = 0; i < DATA_W / 32; i++) data[i*32+:32] = $urandom;
    return data;
  endfunction

  // A memory read as the NP queue hands it over at the tag take. The length, the address
  // within its page and the byte enables are drawn in post_randomize, because the solver
  // of Verilator 5.052 is slow on these rules and a test draws thousands of reads. A test
  // that needs a fixed shape sets those fields after randomize().
  class npt_read;
    bit [9:0] length;
    rand bit [3:0] first_be;
    rand bit [3:0] last_be;
    rand bit [63:0] addr;
    rand bit is_4dw;
    rand bit [2:0] tc;
    rand bit [2:0] attr;
    rand bit [15:0] xlat_rid;
    rand bit [15:0] orig_rid;
    rand bit [PCIE_TAG_W-1:0] orig_tag;
    int unsigned max_dw = 128;

    // a read never crosses 4 KiB
    function void post_randomize();
      length = 10'($urandom_range(max_dw, 1));
      addr[11:0] = 12'($urandom_range((4096 - 4 * length) / 4) * 4);
      if (length == 1) begin
        last_be = 4'b0000;
      end else begin
        if (first_be == 4'b0000) first_be = 4'($urandom_range(15, 1));
        if (last_be == 4'b0000) last_be = 4'($urandom_range(15, 1));
      end
    endfunction

    function int unsigned dwords();
      return (length == 0) ? 1024 : length;
    endfunction

    // Enabled bytes of the request, counted from its first dword.
    function void span(output int first, output int last);
      int unsigned total = dwords() * 4;
      first = -1;
      last  = -1;
      for (int unsigned b = 0; b < total; b++) begin
        bit on;
        if (b < 4) on = first_be[b];
        else if (b >= total - 4) on = last_be[b-(total-4)];
        else on = 1'b1;
        if (dwords() == 1) on = first_be[b];
        if (on) begin
          if (first < 0) first = b;
          last = b;
        end
      end
    endfunction

    function int unsigned byte_count();
      int first, last;
      span(first, last);
      return (first < 0) ? 1 : last - first + 1;
    endfunction

    function int unsigned lower_addr();
      int first, last;
      span(first, last);
      return (addr[6:0] & 7'h7c) + ((first < 0) ? 0 : first);
    endfunction

    function logic [HDR_W-1:0] header();
      logic [31:0] dw[4];
      dw[0] = '0;
      dw[0][31:29] = is_4dw ? 3'b001 : 3'b000;
      dw[0][22:20] = tc;
      dw[0][18] = attr[2];
      dw[0][13:12] = attr[1:0];
      dw[0][9:0] = length;
      dw[1] = {xlat_rid, 8'($urandom), last_be, first_be};
      if (is_4dw) begin
        dw[2] = addr[63:32];
        dw[3] = {addr[31:2], 2'b00};
      end else begin
        dw[2] = {addr[31:2], 2'b00};
        dw[3] = $urandom;
      end
      return {dw[3], dw[2], dw[1], dw[0]};
    endfunction
  endclass

  // One completion as the completer sends it.
  class npt_cpl;
    bit [15:0] cpl_id;
    bit [15:0] req_id;
    bit [PCIE_TAG_W-1:0] tag;
    bit [2:0] status = CPL_SC;
    bit [2:0] tc;
    bit [2:0] attr;
    bit ep;
    bit td;
    // padding dword of the header slot, random unless given
    bit pad_given;
    bit [31:0] pad_dw3;
    int unsigned byte_count;
    bit [6:0] lower_addr;
    int unsigned payload_dw;
    bit has_data = 1'b1;
    bit bad;
    bit hdr_err;
    err_type_e hdr_err_type = ERR_MALFORMED;
    bit unsup;
    int unsigned start_cycle;
    // half the completion must start in, or -1 for the first free one
    int start_lane = -1;

    function logic [HDR_W-1:0] header();
      logic [31:0] dw[4];
      dw[0] = '0;
      dw[0][31:24] = has_data ? FT_CPLD : FT_CPL;
      dw[0][23] = tag[9];
      dw[0][22:20] = tc;
      dw[0][19] = tag[8];
      dw[0][18] = attr[2];
      dw[0][15] = td;
      dw[0][14] = ep;
      dw[0][13:12] = attr[1:0];
      dw[0][9:0] = has_data ? 10'(payload_dw) : 10'd0;
      dw[1] = {cpl_id, status, 1'b0, 12'(byte_count)};
      dw[2] = {req_id, tag[7:0], 1'b0, lower_addr};
      dw[3] = pad_given ? pad_dw3 : $urandom;
      return {dw[3], dw[2], dw[1], dw[0]};
    endfunction

    function int unsigned beats();
      int unsigned dw = has_data ? payload_dw : 0;
      return 1 + ((dw > 12) ? (dw - 12 + 15) / 16 : 0);
    endfunction

    function void build(ref ing_beat_t out[$]);
      int unsigned n = beats();
      int unsigned dw = has_data ? payload_dw : 0;
      for (int unsigned i = 0; i < n; i++) begin
        ing_beat_t beat;
        beat.valid = 1'b1;
        beat.sop   = (i == 0);
        beat.eop   = (i == n - 1);
        beat.data  = random_data();
        if (i == 0) beat.data[HDR_W-1:0] = header();
        if (n == 1) beat.dw_count = DW_CNT_W'(4 + dw);
        else beat.dw_count = DW_CNT_W'(((dw - 12 - 1) % 16) + 1);
        if (!beat.eop) beat.dw_count = DW_CNT_W'(16);
        beat.bad = beat.eop && bad;
        beat.hdr = '0;
        beat.payload_dw = 'x;
        beat.hdr_err = 1'b0;
        beat.hdr_err_type = ERR_MALFORMED;
        if (i == 0) begin
          beat.hdr.kind = unsup ? TK_CPL_UNSUP : TK_CPL;
          beat.hdr.fmt_type = has_data ? FT_CPLD : FT_CPL;
          beat.hdr.has_data = has_data;
          beat.hdr.tc = tc;
          beat.hdr.attr = attr;
          beat.hdr.ep = ep;
          beat.hdr.td = td;
          beat.hdr.length = has_data ? 10'(payload_dw) : 10'd0;
          beat.hdr.req_id = req_id;
          beat.hdr.tag = tag;
          beat.hdr.cpl_id = cpl_id;
          beat.hdr.cpl_status = status;
          beat.hdr.byte_count = 12'(byte_count);
          beat.hdr.lower_addr = lower_addr;
          beat.payload_dw = 11'(dw);
          beat.hdr_err = hdr_err;
          beat.hdr_err_type = hdr_err_type;
        end
        out.push_back(beat);
      end
    endfunction
  endclass

  // Reference model, stepped once per cycle with the inputs of that cycle.
  class npt_model;
    typedef enum {
      S_FREE,
      S_ALLOC,
      S_LIVE,
      S_QUAR
    } tag_state_e;

    typedef struct {
      bit written;
      bit [15:0] xlat_rid;
      bit [15:0] orig_rid;
      bit [PCIE_TAG_W-1:0] orig_tag;
      bit [2:0] tc;
      bit [2:0] attr;
      int unsigned byte_count;
      int unsigned lower_addr;
    } entry_t;

    typedef struct {
      int unsigned cycle;
      ing_beat_t beat[MAX_LANES];
      bit cpl[MAX_LANES];
    } piped_t;

    side_e req_side;
    bit [15:0] cpl_id;

    // beat halves; with two, the low half is matched first and the high half sees its result
    int unsigned lanes = 1;

    // containment of each side, an input like the others
    bit [1:0] contained;
    int unsigned block_qw;
    int unsigned cycle;

    // registers
    int unsigned prescale;
    int unsigned limit;
    int unsigned prescale_count;
    bit tick_prev;
    int unsigned late_prev;
    int unsigned unexp_prev;
    int unsigned release_prev_tags[$];
    int unsigned late_count;
    int unsigned unexp_count;
    int unsigned tmo_count;

    // tags
    tag_state_e state[TAGS];
    bit busy[TAGS];
    int unsigned age[TAGS];
    entry_t entry[TAGS];
    int unsigned free_list[$];
    int unsigned init_next;
    bit init_done;
    bit take_hist[2];
    int unsigned take_tag_hist[2];
    entry_t take_entry_hist[2];
    bit cand_valid;
    int unsigned cand;
    int unsigned cand_ptr;
    bit qcand_valid;
    int unsigned qcand;
    int unsigned qcand_ptr;
    int unsigned holds;

    // how long tags wait for their turn, for the bound of the round-robin picks
    bit expirable_prev[TAGS];
    bit releasable_prev[TAGS];
    int unsigned due_from[TAGS];
    int unsigned holds_from[TAGS];
    int unsigned release_due_from[TAGS];
    int unsigned worst_expiry_wait;
    int unsigned worst_release_wait;

    // completion path
    piped_t pipe[$];
    bit in_cpl;
    bit cur_fwd;
    int unsigned cur_tag;
    bit cur_release;
    bit cur_status_err;
    logic [HDR_W-1:0] cur_hdr;
    logic [10:0] cur_payload_dw;
    int unsigned cur_next_bc;
    int unsigned cur_next_la;

    // output paths
    err_event_t match_event_prev[MAX_LANES];
    bit expire_prev;
    tmo_req_t expire_prev_req;
    tmo_req_t tmo_q[$];
    int unsigned backlog;

    // expectations by cycle, and for fc and err by cycle * MAX_LANES + lane
    fc_beat_t exp_fc[int unsigned];
    err_event_t exp_err[int unsigned];
    err_event_t exp_tmo_err[int unsigned];
    cr_rel_t exp_cr[int unsigned];
    logic [MAX_CHANNELS-1:0][63:0] exp_rdata[int unsigned];

    // what happened, for the tests
    outcome_t outcomes[$];
    int unsigned expiries[$];
    int unsigned expiry_cycles[$];
    int unsigned unquar_tags[$];
    int unsigned unquar_cycles[$];
    int unsigned fwd_beats;
    int unsigned fwd_entry_cycles[$];
    int unsigned commits_partial;
    int unsigned releases;
    int unsigned quiet_expiries;

    function new(side_e req_side, bit [15:0] cpl_id, int unsigned lanes = 1);
      this.req_side = req_side;
      this.lanes = lanes;
      this.cpl_id = cpl_id;
      block_qw = ((req_side == SIDE_C) ? 32'h0C00 : 32'h0D00) >> 3;
      reset(0);
    endfunction

    // state right after a reset; first_cycle is the first cycle out of reset
    function void reset(int unsigned first_cycle);
      cycle = first_cycle;
      prescale = 53300;
      limit = 100;
      prescale_count = 0;
      tick_prev = 1'b0;
      late_prev = 0;
      unexp_prev = 0;
      release_prev_tags.delete();
      late_count = 0;
      unexp_count = 0;
      tmo_count = 0;
      for (int i = 0; i < TAGS; i++) begin
        state[i] = S_FREE;
        busy[i] = 1'b0;
        age[i] = 0;
        entry[i].written = 1'b0;
      end
      free_list.delete();
      init_next          = 0;
      init_done          = 1'b0;
      take_hist          = '{0, 0};
      cand_valid         = 1'b0;
      qcand_valid        = 1'b0;
      cand_ptr           = TAGS - 1;
      qcand_ptr          = TAGS - 1;
      holds              = 0;
      worst_expiry_wait  = 0;
      worst_release_wait = 0;
      expirable_prev     = '{default: 0};
      releasable_prev    = '{default: 0};
      pipe.delete();
      in_cpl = 1'b0;
      cur_fwd = 1'b0;
      match_event_prev = '{default: '0};
      expire_prev = 1'b0;
      tmo_q.delete();
      backlog = 0;
      exp_fc.delete();
      exp_err.delete();
      exp_tmo_err.delete();
      exp_cr.delete();
      exp_rdata.delete();
    endfunction

    function side_e cpl_side();
      return side_e'(~req_side);
    endfunction

    // tag offer in the current cycle
    function bit avail();
      return init_done && free_list.size() > 0;
    endfunction

    function int unsigned offer();
      return free_list[0];
    endfunction

    function bit tmo_valid();
      return tmo_q.size() > 0;
    endfunction

    function int unsigned live_tags();
      int unsigned n = 0;
      foreach (state[i]) if (state[i] == S_LIVE) n++;
      return n;
    endfunction

    // Cycle of the expiry of a lone live tag: three cycles after the tick that brings its
    // age to the limit. A tick of the previous cycle still counts.
    function int unsigned predict_expiry(int unsigned tag);
      int unsigned period = (prescale == 0) ? 1 : prescale;
      int unsigned next_tick = cycle + (period - 1 - prescale_count);
      int unsigned needed = (limit > age[tag]) ? limit - age[tag] : 0;
      if (needed == 0) return cycle + 2;
      if (tick_prev) begin
        if (needed == 1) return cycle + 2;
        needed--;
      end
      return next_tick + (needed - 1) * period + 3;
    endfunction

    function err_event_t timeout_event(tmo_req_t req);
      err_event_t ev;
      logic [31:0] dw0, dw1, dw2;
      dw0 = {FT_CPL, 24'h0};
      dw0[23] = req.tag[9];
      dw0[22:20] = req.tc;
      dw0[19] = req.tag[8];
      dw0[18] = req.attr[2];
      dw0[13:12] = req.attr[1:0];
      dw1 = {cpl_id, CPL_CA, 1'b0, req.byte_count[11:0]};
      dw2 = {req.req_id, req.tag[7:0], 1'b0, req.lower_addr};
      ev.valid = 1'b1;
      ev.etype = ERR_CPL_TIMEOUT;
      ev.side = req_side;
      ev.hdr = {32'h0, dw2, dw1, dw0};
      ev.pfx_valid = 1'b0;
      ev.pfx = '0;
      return ev;
    endfunction

    int unsigned live_at_start;

    function logic [31:0] reg_value(int unsigned index);
      case (index)
        0: return prescale;
        1: return limit;
        2: return live_at_start;
        3: return late_count;
        4: return unexp_count;
        5: return tmo_count;
        default: return 0;
      endcase
    endfunction

    function entry_t take_entry(take_t tk);
      npt_read r = new();
      entry_t  e;
      r.length = tk.hdr[9:0];
      r.first_be = tk.hdr[35:32];
      r.last_be = tk.hdr[39:36];
      r.is_4dw = tk.hdr[29];
      r.addr = r.is_4dw ? {tk.hdr[95:64], tk.hdr[127:96]} : {32'h0, tk.hdr[95:64]};
      e.written = 1'b1;
      e.xlat_rid = tk.hdr[63:48];
      e.orig_rid = tk.orig_rid;
      e.orig_tag = tk.orig_tag;
      e.tc = tk.hdr[22:20];
      e.attr = {tk.hdr[18], tk.hdr[13:12]};
      e.byte_count = r.byte_count();
      e.lower_addr = r.lower_addr();
      return e;
    endfunction

    // The match stage of one half, against the tag state as the halves before it left it.
    function void match_half(ing_beat_t b, int unsigned lane, int unsigned entered_cycle,
                             int expire_tag, ref err_event_t match_event[MAX_LANES],
                             ref bit drop[MAX_LANES], ref int unsigned drop_dw[MAX_LANES],
                             ref int unsigned late_n, ref int unsigned unexp_n,
                             ref int unsigned released[$]);
      bit fwd_beat;
      if (b.sop) begin
        outcome_e outcome;
        int unsigned t = b.hdr.tag;
        cur_hdr = b.data[HDR_W-1:0];
        cur_payload_dw = b.payload_dw;
        cur_fwd = 1'b0;
        if (b.hdr_err) begin
          // reported by RX framing, dropped here without an event
          outcome = OUT_HDR_ERR;
        end else if (b.hdr.kind == TK_CPL_UNSUP || t >= TAGS) begin
          outcome = OUT_UNEXP;
        end else begin
          bit rid_ok = entry[t].written && entry[t].xlat_rid == b.hdr.req_id;
          if (rid_ok && (state[t] == S_QUAR || (state[t] == S_LIVE && expire_tag == int'(t))))
          begin
            outcome = OUT_LATE;
          end else if (rid_ok && state[t] == S_LIVE) begin
            int unsigned bc = (b.hdr.byte_count == 0) ? 4096 : b.hdr.byte_count;
            int unsigned span = 4 * b.payload_dw - b.hdr.lower_addr[1:0];
            bit in_order = b.hdr.has_data && b.payload_dw != 0 && bc == entry[t].byte_count &&
                b.hdr.lower_addr == entry[t].lower_addr && (span < bc || span - bc < 4);
            if (b.hdr.cpl_status != CPL_SC || in_order) begin
              outcome = OUT_FWD;
              cur_fwd = 1'b1;
              cur_tag = t;
              cur_status_err = b.hdr.cpl_status != CPL_SC;
              cur_release = cur_status_err || span >= bc;
              cur_next_bc = bc - span;
              cur_next_la = (b.hdr.lower_addr + span) % 128;
            end else begin
              outcome = OUT_MISMATCH;
            end
          end else begin
            outcome = OUT_UNEXP;
          end
        end
        outcomes.push_back('{cycle: cycle, tag: t, outcome: outcome, lane: lane});
        if (outcome != OUT_FWD) begin
          drop[lane] = 1'b1;
          drop_dw[lane] = b.payload_dw;
        end
        if (outcome inside {OUT_UNEXP, OUT_LATE, OUT_MISMATCH}) begin
          match_event[lane] = '{
              valid: 1'b1,
              etype: (outcome == OUT_UNEXP) ? ERR_CPL_UNEXPECTED :
                  (outcome == OUT_LATE) ? ERR_CPL_LATE : ERR_CPL_MISMATCH,
              side: cpl_side(),
              hdr: cur_hdr,
              pfx_valid: 1'b0,
              pfx: '0
          };
        end
        if (outcome == OUT_UNEXP) unexp_n++;
        if (outcome == OUT_LATE) late_n++;
        if (cur_fwd && !b.eop) busy[cur_tag] = 1'b1;
      end
      fwd_beat = cur_fwd;
      if (fwd_beat) begin
        fc_beat_t f;
        f.valid = 1'b1;
        f.sop = b.sop;
        f.eop = b.eop;
        f.data = b.data;
        f.dw_count = b.dw_count;
        f.payload_dw = cur_payload_dw;
        f.bad = b.bad;
        // TD cleared and the padding dword zero on TX
        if (b.sop) begin
          f.data[15] = 1'b0;
          f.data[127:96] = 32'h0;
          f.data[63:48] = cpl_id;
          f.data[95:80] = entry[cur_tag].orig_rid;
          f.data[79:72] = entry[cur_tag].orig_tag[7:0];
          f.data[23] = entry[cur_tag].orig_tag[9];
          f.data[19] = entry[cur_tag].orig_tag[8];
        end
        exp_fc[(cycle+CPL_TO_FC-CPL_TO_STAGE3)*MAX_LANES+lane] = f;
        if (b.sop) fwd_entry_cycles.push_back(entered_cycle);
        fwd_beats++;
        if (b.eop) begin
          busy[cur_tag] = 1'b0;
          if (!b.bad) begin
            if (cur_release) begin
              released.push_back(cur_tag);
              state[cur_tag] = S_FREE;
              releases++;
              if (cur_status_err) begin
                match_event[lane] = '{
                    valid: 1'b1,
                    etype: ERR_CPL_STATUS,
                    side: cpl_side(),
                    hdr: cur_hdr,
                    pfx_valid: 1'b0,
                    pfx: '0
                };
              end
            end else begin
              commits_partial++;
              entry[cur_tag].byte_count = cur_next_bc;
              entry[cur_tag].lower_addr = cur_next_la;
            end
          end
        end
      end
      if (b.eop) cur_fwd = 1'b0;
    endfunction

    function void step(ing_beat_t in[MAX_LANES], take_t tk, csr_in_t csr, bit tmo_ready);
      bit expirable[TAGS];
      bit releasable[TAGS];
      bit tick;
      int expire_tag;
      int unquar_tag;
      bit room;
      err_event_t match_event[MAX_LANES];
      bit drop[MAX_LANES];
      int unsigned drop_dw[MAX_LANES];
      int unsigned released[$];
      int unsigned late_n;
      int unsigned unexp_n;
      int unsigned period;
      int unsigned taken_tag;
      bit force_expire;
      bit quiet;
      tag_state_e start[TAGS];

      start = state;
      live_at_start = live_tags();
      period = (prescale == 0) ? 1 : prescale;
      tick = (prescale_count + 1 >= period);
      // Containment of either side expires every live tag. When the requester's side is the
      // contained one, the expiry is quiet: no timeout request, no event, no room needed.
      force_expire = contained != 2'b00;
      quiet = contained[req_side];
      foreach (state[i]) begin
        bit aged = limit != 0 && age[i] >= limit;
        expirable[i]  = state[i] == S_LIVE && !busy[i] && (aged || force_expire);
        releasable[i] = state[i] == S_QUAR && (aged || limit == 0);
        if (expirable[i] && !expirable_prev[i]) begin
          due_from[i]   = cycle;
          holds_from[i] = holds;
        end
        if (releasable[i] && !releasable_prev[i]) release_due_from[i] = cycle;
      end
      expirable_prev = expirable;
      releasable_prev = releasable;

      // expiry, when the timeout queue has room; error reporting never holds it back
      room = tmo_q.size() + expire_prev < TMO_SLOTS;
      expire_tag = (cand_valid && expirable[cand] && (room || quiet)) ? int'(cand) : -1;
      if (expire_tag >= 0 && quiet) quiet_expiries++;

      // match stage, one beat: the expiry of this cycle holds for both halves, and the halves
      // go in order
      match_event = '{default: '0};
      drop = '{default: 0};
      drop_dw = '{default: 0};
      late_n = 0;
      unexp_n = 0;
      if (pipe.size() > 0 && pipe[0].cycle + CPL_TO_STAGE3 == cycle) begin
        piped_t entered = pipe.pop_front();
        for (int unsigned lane = 0; lane < lanes; lane++) begin
          if (entered.cpl[lane]) begin
            match_half(entered.beat[lane], lane, entered.cycle, expire_tag, match_event, drop,
                       drop_dw, late_n, unexp_n, released);
          end
        end
      end

      // quarantine release
      unquar_tag = (qcand_valid && releasable[qcand]) ? int'(qcand) : -1;

      // tag take
      if (tk.take) begin
        if (!avail()) $error("model: take without a tag on offer");
        taken_tag = free_list.pop_front();
        state[taken_tag] = S_ALLOC;
      end

      // Registers read this cycle. In the default build a read returns the values from the
      // start of the cycle. In the x16 build the channels go in order, so a read sees the
      // writes of the lower channels.
      begin
        bit prescale_write = 1'b0;
        bit [5:0] cleared = '0;
        int unsigned channels = 2 * lanes;
        int unsigned prescale_start = prescale;
        int unsigned limit_start = limit;
        for (int s = 0; s < channels; s++) begin
          int unsigned qw = csr.addr[s];
          bit hit = csr.req[s] && qw >= block_qw && qw < block_qw + 3;
          exp_rdata[cycle+1][s] = '0;
          if (hit && !csr.write[s]) begin
            logic [31:0] value[2];
            for (int half = 0; half < 2; half++) begin
              int unsigned index = 2 * (qw - block_qw) + half;
              value[half] = reg_value(index);
              if (lanes == 1) begin
                if (index == 0) value[half] = prescale_start;
                if (index == 1) value[half] = limit_start;
              end else if (index >= 3 && cleared[index]) begin
                value[half] = 0;
              end
            end
            exp_rdata[cycle+1][s] = {value[1], value[0]};
          end
          if (hit && csr.write[s]) begin
            for (int half = 0; half < 2; half++) begin
              int unsigned index = 2 * (qw - block_qw) + half;
              bit [3:0] strb = csr.strb[s][half*4+:4];
              bit [31:0] value = csr.wdata[s][half*32+:32];
              if (strb != 0) begin
                if (index == 0) begin
                  prescale_write = 1'b1;
                  for (int b = 0; b < 3; b++) if (strb[b]) prescale[b*8+:8] = value[b*8+:8];
                end
                if (index == 1 && strb[0]) limit = value[7:0];
                if (index >= 3) cleared[index] = 1'b1;
              end
            end
          end
        end

        // ages count with the limit of the start of the cycle
        foreach (age[i]) begin
          if (take_hist[1] && take_tag_hist[1] == i) age[i] = 0;
          else if (expire_tag == i) age[i] = 0;
          else if (tick_prev && (start[i] == S_LIVE || start[i] == S_QUAR) && age[i] < AGE_MAX)
            age[i]++;
        end

        // new live tag, expiry and quarantine release
        if (take_hist[1]) begin
          state[take_tag_hist[1]] = S_LIVE;
          entry[take_tag_hist[1]] = take_entry_hist[1];
        end
        if (expire_tag >= 0) begin
          int unsigned waited = cycle - due_from[expire_tag] - (holds - holds_from[expire_tag]);
          if (waited > worst_expiry_wait) worst_expiry_wait = waited;
          state[expire_tag] = S_QUAR;
          expiries.push_back(expire_tag);
          expiry_cycles.push_back(cycle);
        end
        if (unquar_tag >= 0) begin
          if (cycle - release_due_from[unquar_tag] > worst_release_wait)
            worst_release_wait = cycle - release_due_from[unquar_tag];
          state[unquar_tag] = S_FREE;
          unquar_tags.push_back(unquar_tag);
          unquar_cycles.push_back(cycle);
        end

        // free list: releases of last cycle, low half first, then this cycle's quarantine
        // release
        if (!init_done) begin
          free_list.push_back(init_next);
          init_next++;
          if (init_next == TAGS) init_done = 1'b1;
        end else begin
          foreach (release_prev_tags[i]) free_list.push_back(release_prev_tags[i]);
          if (unquar_tag >= 0) free_list.push_back(unquar_tag);
        end

        // Next candidates: the first qualifying tag after the last candidate, in cyclic order,
        // leaving out the current one. An expiry candidate held back for room stays.
        begin
          bit hold = cand_valid && !(room || quiet);
          bit last_valid = cand_valid;
          int unsigned last = cand;
          bit qlast_valid = qcand_valid;
          int unsigned qlast = qcand;
          if (hold) holds++;
          if (!hold) begin
            cand_valid = 1'b0;
            for (int k = 1; k <= TAGS; k++) begin
              int unsigned i = (cand_ptr + k) % TAGS;
              if (!cand_valid && expirable[i] && !(last_valid && i == last)) begin
                cand_valid = 1'b1;
                cand = i;
              end
            end
            if (cand_valid) cand_ptr = cand;
          end
          qcand_valid = 1'b0;
          for (int k = 1; k <= TAGS; k++) begin
            int unsigned i = (qcand_ptr + k) % TAGS;
            if (!qcand_valid && releasable[i] && !(qlast_valid && i == qlast)) begin
              qcand_valid = 1'b1;
              qcand = i;
            end
          end
          if (qcand_valid) qcand_ptr = qcand;
        end

        // take pipeline
        take_hist[1] = take_hist[0];
        take_tag_hist[1] = take_tag_hist[0];
        take_entry_hist[1] = take_entry_hist[0];
        take_hist[0] = tk.take;
        if (tk.take) begin
          take_tag_hist[0]   = taken_tag;
          take_entry_hist[0] = take_entry(tk);
        end

        // prescaler and counters
        prescale_count = (prescale_write || tick) ? 0 : prescale_count + 1;
        tick_prev = tick;
        if (cleared[3]) late_count = 0;
        if (cleared[4]) unexp_count = 0;
        if (cleared[5]) tmo_count = 0;
        if (expire_prev && tmo_count != 32'hffff_ffff) tmo_count++;
        late_count = saturate(late_count, late_prev);
        unexp_count = saturate(unexp_count, unexp_prev);
        late_prev = late_n;
        unexp_prev = unexp_n;
        release_prev_tags = released;
      end

      // error outputs, match stage events and timeouts apart, two cycles after their cause
      for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
        exp_err[(cycle+1)*MAX_LANES+lane] = match_event_prev[lane];
      end
      exp_tmo_err[cycle+1] = expire_prev ? timeout_event(expire_prev_req) : '0;

      // timeout requests
      if (tmo_q.size() > 0 && tmo_ready) void'(tmo_q.pop_front());
      if (expire_prev) tmo_q.push_back(expire_prev_req);
      match_event_prev = match_event;
      expire_prev = expire_tag >= 0 && !quiet;
      if (expire_tag >= 0) begin
        expire_prev_req.req_id = entry[expire_tag].orig_rid;
        expire_prev_req.tag = entry[expire_tag].orig_tag;
        expire_prev_req.tc = entry[expire_tag].tc;
        expire_prev_req.attr = entry[expire_tag].attr;
        expire_prev_req.byte_count = entry[expire_tag].byte_count;
        expire_prev_req.lower_addr = entry[expire_tag].lower_addr;
      end

      // credits of drops, every lane's in one release
      begin
        int unsigned out_now = (backlog > 127) ? 127 : backlog;
        int unsigned dropped = 0;
        cr_rel_t cr = CR_REL_NONE;
        backlog = backlog - out_now;
        for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
          if (drop[lane]) begin
            dropped++;
            backlog += (drop_dw[lane] + 3) / 4;
          end
        end
        cr.cpl_hdr = 2'(dropped);
        cr.cpl_data = (backlog > 127) ? 7'd127 : 7'(backlog);
        exp_cr[cycle+1] = cr;
      end

      // completion beats enter the pipeline, other TLPs on the shared path are not ours; a
      // TLP that starts in the high half goes on in the next beat's low half
      begin
        piped_t p;
        bit any = 1'b0;
        p.cycle = cycle;
        for (int unsigned lane = 0; lane < lanes; lane++) begin
          p.beat[lane] = in[lane];
          if (in[lane].valid && in[lane].sop)
            in_cpl = in[lane].hdr.kind == TK_CPL || in[lane].hdr.kind == TK_CPL_UNSUP;
          p.cpl[lane] = in[lane].valid && in_cpl;
          any |= p.cpl[lane];
        end
        if (any) pipe.push_back(p);
      end
      cycle++;
    endfunction

    function int unsigned saturate(int unsigned value, int unsigned add);
      longint unsigned sum = longint'(value) + add;
      return (sum > 32'hffff_ffff) ? 32'hffff_ffff : 32'(sum);
    endfunction
  endclass

  // Driver of completions, tag takes, timeout ready and register accesses, and the checks
  // of every output against the model, cycle by cycle.
  class npt_env #(
      int unsigned LANES = 1
  );
    localparam int unsigned CHANNELS = 2 * LANES;

    virtual nk_ing_if #(.LANES(LANES)) ing;
    virtual nk_tag_if tag_port;
    virtual nk_tmo_if tmo;
    virtual nk_csr_if #(.LANES(LANES)) csr;
    virtual nk_qwr_if #(.LANES(LANES)) fc;
    npt_model model;
    string where = "npt";

    bit active;
    int unsigned cycle;

    // stimulus
    ing_beat_t sending[$];
    npt_cpl cpl_q[$];
    int unsigned other_tlps;
    npt_read np_q[$];
    csr_in_t csr_q[$];
    int unsigned take_percent = 100;
    int unsigned ready_percent = 100;
    int unsigned take_gap;
    int unsigned last_take_cycle;
    // chance that a half which could start a TLP stays idle
    int unsigned idle_percent = 0;
    bit [1:0] contained;
    bit ready_low[int unsigned];

    // what the ports showed, for the pick tests and the x16 tests
    take_log_t take_log[$];
    err_log_t err_log[$];
    tmo_err_log_t tmo_err_log[$];

    // requester view, by tracker tag
    npt_read issued[TAGS];
    bit outstanding[TAGS];
    int unsigned remaining[TAGS];
    int unsigned next_la[TAGS];
    int unsigned issue_cycle[TAGS];
    int unsigned takes;
    int unsigned waited_cycles;
    int unsigned no_tag_cycles;

    // measurements
    int unsigned latency_min = '1;
    int unsigned latency_max;
    int unsigned fc_beats;
    int unsigned fc_payload_bytes;
    int unsigned fc_sops;
    int unsigned tmo_seen;
    int unsigned err_seen;
    int unsigned tmo_err_seen;
    int unsigned cr_hdr_total;
    int unsigned cr_data_total;

    function new(npt_model model);
      this.model = model;
    endfunction

    function void start(int unsigned first_cycle);
      active = 1'b1;
      cycle  = first_cycle;
      model.reset(first_cycle);
      last_take_cycle = 0;
    endfunction

    function void error(string message);
      nk_report::error(where, $sformatf("cycle %0d: %s", cycle, message));
    endfunction

    // outputs of the current cycle
    function void check(err_event_t [LANES-1:0] err, err_event_t tmo_err, cr_rel_t cr_rel);
      fc_beat_t exp_fc;
      err_event_t exp_err;
      err_event_t exp_tmo_err;
      cr_rel_t exp_cr;
      logic [MAX_CHANNELS-1:0][63:0] exp_rdata;

      if (tag_port.avail !== model.avail()) begin
        error($sformatf("tag.avail %b, model %b", tag_port.avail, model.avail()));
      end else if (model.avail() && tag_port.tag !== TAG_W'(model.offer())) begin
        error($sformatf("tag.tag %0d, model %0d", tag_port.tag, model.offer()));
      end

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned key = cycle * MAX_LANES + lane;
        exp_fc = '{default: 0};
        if (model.exp_fc.exists(key)) exp_fc = model.exp_fc[key];
        model.exp_fc.delete(key);
        if (fc.valid[lane] !== exp_fc.valid) begin
          error($sformatf("fc.valid[%0d] %b, model %b", lane, fc.valid[lane], exp_fc.valid));
        end else if (exp_fc.valid) begin
          if (fc.sop[lane] !== exp_fc.sop || fc.eop[lane] !== exp_fc.eop ||
              fc.bad[lane] !== exp_fc.bad || fc.dw_count[lane] !== exp_fc.dw_count ||
              fc.payload_dw[lane] !== exp_fc.payload_dw)
            error($sformatf(
                  "fc[%0d] beat sop %b eop %b bad %b dw %0d pdw %0d, model %b %b %b %0d %0d",
                  lane,
                  fc.sop[lane],
                  fc.eop[lane],
                  fc.bad[lane],
                  fc.dw_count[lane],
                  fc.payload_dw[lane],
                  exp_fc.sop,
                  exp_fc.eop,
                  exp_fc.bad,
                  exp_fc.dw_count,
                  exp_fc.payload_dw
                  ));
          if (fc.data[lane] !== exp_fc.data)
            error($sformatf("fc[%0d] data differs, header %h, model %h", lane,
                            fc.data[lane][127:0], exp_fc.data[127:0]));
          if (fc.tracked[lane] !== 1'b0) error($sformatf("fc.tracked[%0d] set", lane));
          fc_beats++;
          if (fc.sop[lane]) begin
            int unsigned latency;
            fc_sops++;
            fc_payload_bytes += 4 * fc.payload_dw[lane];
            if (model.fwd_entry_cycles.size() == 0) begin
              error("fc header without a completion");
            end else begin
              latency = cycle - model.fwd_entry_cycles.pop_front();
              if (latency < latency_min) latency_min = latency;
              if (latency > latency_max) latency_max = latency;
            end
          end
        end
      end

      if (tmo.valid !== model.tmo_valid()) begin
        error($sformatf("tmo.valid %b, model %b", tmo.valid, model.tmo_valid()));
      end else if (tmo.valid) begin
        tmo_req_t e = model.tmo_q[0];
        if (tmo.req_id !== e.req_id || tmo.tag !== e.tag || tmo.tc !== e.tc ||
            tmo.attr !== e.attr || tmo.byte_count !== e.byte_count ||
            tmo.lower_addr !== e.lower_addr)
          error($sformatf(
                "tmo rid %h tag %h bc %0d la %h, model %h %h %0d %h",
                tmo.req_id,
                tmo.tag,
                tmo.byte_count,
                tmo.lower_addr,
                e.req_id,
                e.tag,
                e.byte_count,
                e.lower_addr
                ));
      end

      for (int unsigned lane = 0; lane < LANES; lane++) begin
        int unsigned key = cycle * MAX_LANES + lane;
        exp_err = '0;
        if (model.exp_err.exists(key)) exp_err = model.exp_err[key];
        model.exp_err.delete(key);
        if (err[lane].valid !== exp_err.valid) begin
          error($sformatf(
                "err[%0d].valid %b (%s), model %b (%s)",
                lane,
                err[lane].valid,
                err[lane].etype.name(),
                exp_err.valid,
                exp_err.etype.name()
                ));
        end else if (exp_err.valid) begin
          err_seen++;
          err_log.push_back('{cycle: cycle, lane: lane, etype: exp_err.etype});
          if (err[lane] !== exp_err)
            error($sformatf(
                  "err[%0d] %s side %0d hdr %h, model %s side %0d hdr %h",
                  lane,
                  err[lane].etype.name(),
                  err[lane].side,
                  err[lane].hdr,
                  exp_err.etype.name(),
                  exp_err.side,
                  exp_err.hdr
                  ));
        end
      end

      exp_tmo_err = '0;
      if (model.exp_tmo_err.exists(cycle)) exp_tmo_err = model.exp_tmo_err[cycle];
      model.exp_tmo_err.delete(cycle);
      if (tmo_err.valid !== exp_tmo_err.valid) begin
        error($sformatf("tmo_err.valid %b, model %b", tmo_err.valid, exp_tmo_err.valid));
      end else if (exp_tmo_err.valid) begin
        tmo_err_seen++;
        tmo_err_log.push_back('{cycle: cycle, hdr: tmo_err.hdr});
        if (tmo_err !== exp_tmo_err)
          error($sformatf(
                "tmo_err %s side %0d hdr %h, model %s side %0d hdr %h",
                tmo_err.etype.name(),
                tmo_err.side,
                tmo_err.hdr,
                exp_tmo_err.etype.name(),
                exp_tmo_err.side,
                exp_tmo_err.hdr
                ));
      end

      exp_cr = CR_REL_NONE;
      if (model.exp_cr.exists(cycle)) exp_cr = model.exp_cr[cycle];
      model.exp_cr.delete(cycle);
      if (cr_rel !== exp_cr) begin
        error($sformatf(
              "cr_rel cpl %0d/%0d other %h, model %0d/%0d",
              cr_rel.cpl_hdr,
              cr_rel.cpl_data,
              {
                cr_rel.p_hdr, cr_rel.p_data, cr_rel.np_hdr, cr_rel.np_data
              },
              exp_cr.cpl_hdr,
              exp_cr.cpl_data
              ));
      end
      cr_hdr_total += cr_rel.cpl_hdr;
      cr_data_total += cr_rel.cpl_data;

      exp_rdata = '0;
      if (model.exp_rdata.exists(cycle)) exp_rdata = model.exp_rdata[cycle];
      model.exp_rdata.delete(cycle);
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (csr.rdata[channel] !== exp_rdata[channel])
          error($sformatf("csr.rdata[%0d] %h, model %h", channel, csr.rdata[channel],
                          exp_rdata[channel]));
      end
    endfunction

    // inputs of the current cycle, then the model steps with them
    function void drive();
      ing_beat_t beat[MAX_LANES];
      take_t tk;
      csr_in_t c;
      bit ready;

      // Halves in stream order, low then high. A completion starts in the first free half at
      // or after its cycle, or only in its own half when it names one, and its halves follow
      // back to back.
      for (int unsigned lane = 0; lane < MAX_LANES; lane++) begin
        beat[lane] = '{default: 0};
        beat[lane].valid = 1'b0;
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (sending.size() == 0 && cpl_q.size() > 0 && cpl_q[0].start_cycle <= cycle &&
            (cpl_q[0].start_lane < 0 || cpl_q[0].start_lane == int'(lane)) &&
            (idle_percent == 0 || $urandom_range(99) >= idle_percent)) begin
          npt_cpl next = cpl_q.pop_front();
          next.build(sending);
        end
        if (sending.size() > 0) beat[lane] = sending.pop_front();
        ing.valid[lane] = beat[lane].valid;
        ing.sop[lane] = beat[lane].sop;
        ing.eop[lane] = beat[lane].eop;
        ing.data[lane] = beat[lane].data;
        ing.dw_count[lane] = beat[lane].dw_count;
        ing.bad[lane] = beat[lane].bad;
        ing.hdr[lane] = beat[lane].hdr;
        ing.payload_dw[lane] = beat[lane].payload_dw;
        ing.hdr_err[lane] = beat[lane].hdr_err;
        ing.hdr_err_type[lane] = beat[lane].hdr_err_type;
        ing.reg_hit[lane] = 1'b0;
      end
      ing.parity = 1'b0;

      tk = '{default: 0};
      if (np_q.size() > 0) begin
        if (model.avail() && ($urandom_range(
                99
            ) < take_percent) && cycle >= last_take_cycle + take_gap) begin
          npt_read r = np_q.pop_front();
          int unsigned t = model.offer();
          tk.take = 1'b1;
          tk.hdr = r.header();
          tk.orig_rid = r.orig_rid;
          tk.orig_tag = r.orig_tag;
          issued[t] = r;
          outstanding[t] = 1'b1;
          remaining[t] = r.byte_count();
          next_la[t] = r.lower_addr();
          issue_cycle[t] = cycle;
          take_log.push_back('{cycle: cycle, tag: t, orig_rid: r.orig_rid, orig_tag: r.orig_tag});
          last_take_cycle = cycle;
          takes++;
        end else begin
          waited_cycles++;
          if (!model.avail()) no_tag_cycles++;
        end
      end
      tag_port.take = tk.take;
      tag_port.hdr = tk.hdr;
      tag_port.orig_req_id = tk.orig_rid;
      tag_port.orig_tag = tk.orig_tag;

      ready = $urandom_range(99) < ready_percent;
      if (ready_low.exists(cycle)) ready = 1'b0;
      tmo.ready = ready;
      if (ready && model.tmo_valid()) tmo_seen++;

      c = '0;
      if (csr_q.size() > 0) c = csr_q.pop_front();
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        csr.req[channel] = c.req[channel];
        csr.write[channel] = c.write[channel];
        csr.addr[channel] = c.addr[channel];
        csr.strb[channel] = c.strb[channel];
        csr.wdata[channel] = c.wdata[channel];
      end

      model.contained = contained;
      model.step(beat, tk, c, ready);
    endfunction

    function void tick(err_event_t [LANES-1:0] err, err_event_t tmo_err, cr_rel_t cr_rel);
      if (!active) return;
      check(err, tmo_err, cr_rel);
      drive();
      cycle++;
    endfunction

    // idle inputs, for the cycles in reset
    function void idle();
      ing.valid = '0;
      ing.sop = '0;
      ing.eop = '0;
      ing.hdr = '0;
      ing.hdr_err = '0;
      tag_port.take = 1'b0;
      tmo.ready = 1'b1;
      csr.req = '0;
      csr.write = '0;
    endfunction

    // Next completion of an outstanding read in address order. A split ends at a 64-byte
    // boundary, and max_dw limits its payload.
    function npt_cpl next_cpl(int unsigned t, bit split, int unsigned max_dw = 1024,
                              bit advance = 1'b1);
      npt_cpl c = new();
      npt_read r = issued[t];
      int unsigned la = next_la[t];
      int unsigned bc = remaining[t];
      int unsigned end_dw = (la % 4 + bc + 3) / 4;
      int unsigned length_dw = end_dw;
      c.cpl_id = $urandom;
      c.req_id = r.xlat_rid;
      c.tag = t;
      c.tc = r.tc;
      c.attr = r.attr;
      c.byte_count = bc;
      c.lower_addr = la;
      if ((split || end_dw > max_dw) && bc > 64 - la % 64) begin
        int unsigned boundary = (la / 64 + 1) * 64;
        int unsigned limit_dw = (end_dw > max_dw) ? max_dw : end_dw;
        while (boundary + 64 - la < bc && (boundary + 64 - (la & ~3)) / 4 <= limit_dw &&
               $urandom_range(
            1
        ) == 1)
        boundary += 64;
        length_dw = (boundary - (la & ~3)) / 4;
      end
      if (length_dw > max_dw) begin
        // small chunks that need not end at a 64-byte boundary, as in the one-beat tests
        length_dw = max_dw;
      end
      c.payload_dw = length_dw;
      if (advance) consume(c);
      return c;
    endfunction

    // the requester's view after a good completion
    function void consume(npt_cpl c);
      int unsigned t = c.tag;
      int unsigned span = 4 * c.payload_dw - c.lower_addr % 4;
      if (c.status != CPL_SC || span >= remaining[t]) begin
        outstanding[t] = 1'b0;
      end else begin
        remaining[t] -= span;
        next_la[t] = (c.lower_addr + span) % 128;
      end
    endfunction

    function void send(npt_cpl c, int unsigned at = 0);
      c.start_cycle = at;
      cpl_q.push_back(c);
    endfunction

    // a posted write on the shared ingress path, which the tracker must ignore
    function void send_other(int unsigned payload_dw);
      ing_beat_t   beat;
      int unsigned n = 1 + ((payload_dw > 12) ? (payload_dw - 12 + 15) / 16 : 0);
      for (int unsigned i = 0; i < n; i++) begin
        beat = '{default: 0};
        beat.valid = 1'b1;
        beat.sop = (i == 0);
        beat.eop = (i == n - 1);
        beat.data = random_data();
        beat.dw_count = 16;
        beat.hdr.kind = TK_MWR;
        beat.hdr.tag = $urandom;
        beat.payload_dw = 11'(payload_dw);
        sending.push_back(beat);
      end
      other_tlps++;
    endfunction

    // side 0 is the host; lane picks the channel of the side in the x16 build
    function void reg_write(int unsigned side, int unsigned offset, logic [31:0] value,
                            logic [3:0] strb = 4'hf, int unsigned lane = 0);
      csr_in_t c = '0;
      int unsigned base = (model.req_side == SIDE_C) ? 32'h0C00 : 32'h0D00;
      side = side * LANES + lane;
      c.req[side]   = 1'b1;
      c.write[side] = 1'b1;
      c.addr[side]  = CSR_QW_ADDR_W'((base + offset) >> 3);
      c.strb[side]  = (offset % 8 == 4) ? {strb, 4'h0} : {4'h0, strb};
      c.wdata[side] = (offset % 8 == 4) ? {value, 32'h0} : {32'h0, value};
      csr_q.push_back(c);
    endfunction

    function void reg_read(int unsigned side, int unsigned offset, int unsigned lane = 0);
      csr_in_t c = '0;
      int unsigned base = (model.req_side == SIDE_C) ? 32'h0C00 : 32'h0D00;
      side = side * LANES + lane;
      c.req[side]  = 1'b1;
      c.addr[side] = CSR_QW_ADDR_W'((base + offset) >> 3);
      c.strb[side] = 8'hff;
      csr_q.push_back(c);
    endfunction

    function int unsigned count_outcome(outcome_e what);
      int unsigned n = 0;
      foreach (model.outcomes[i]) if (model.outcomes[i].outcome == what) n++;
      return n;
    endfunction

    function int find_outcome(int unsigned t, int unsigned at);
      foreach (model.outcomes[i])
      if (model.outcomes[i].tag == t && model.outcomes[i].cycle == at)
        return int'(model.outcomes[i].outcome);
      return -1;
    endfunction

    function int unsigned outstanding_count();
      int unsigned n = 0;
      foreach (outstanding[i]) n += outstanding[i];
      return n;
    endfunction
  endclass

endpackage

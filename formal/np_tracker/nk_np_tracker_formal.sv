// Proof harness of the non-posted tracker at 16 tags, with one completion lane or two
module nk_np_tracker_formal
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    // 0: tag ownership, 1: timeout progress once completions stop
    parameter bit PROGRESS = 1'b0,
    parameter bit TAKES_AFTER_STOP = 1'b0,
    // 2 as in the x16 build, lane 0 the low half
    parameter int unsigned LANES = 1,
    localparam int unsigned TAGS = 16,
    localparam int unsigned IDX_W = $clog2(TAGS),
    localparam int unsigned CHANNELS = NUM_SIDES * LANES
) (
    input logic clk,

    // NP queue head
    input logic take,
    input logic [HDR_W-1:0] take_hdr,
    input logic [15:0] take_orig_req_id,
    input logic [PCIE_TAG_W-1:0] take_orig_tag,

    // completion halves from RX framing
    input logic [LANES-1:0] in_valid,
    input logic [LANES-1:0] in_sop,
    input logic [LANES-1:0] in_eop,
    input logic [LANES-1:0][DATA_W-1:0] in_data,
    input logic [LANES-1:0][DW_CNT_W-1:0] in_dw_count,
    input logic [LANES-1:0] in_bad,
    input tlp_hdr_t [LANES-1:0] in_hdr,
    input logic [LANES-1:0][10:0] in_payload_dw,
    input logic [LANES-1:0] in_hdr_err,
    input err_type_e [LANES-1:0] in_hdr_err_type,

    // register bus and the rest
    input logic [CHANNELS-1:0] csr_req,
    input logic [CHANNELS-1:0] csr_write,
    input logic [CHANNELS-1:0][CSR_QW_ADDR_W-1:0] csr_addr,
    input logic [CHANNELS-1:0][7:0] csr_strb,
    input logic [CHANNELS-1:0][63:0] csr_wdata,
    input logic tmo_ready,
    input cfg_side_t cfg_req,
    input logic [NUM_SIDES-1:0] contained,
    input logic stop
);

  localparam logic [CSR_QW_ADDR_W-1:0] BLOCK_QW = RB_NPT_C[REG_ADDR_W-1:3];
  localparam int unsigned WAIT_W = 7;

  // reset in the first cycle only
  logic rst_n = 1'b0;
  logic [5:0] cycle = '0;

  always_ff @(posedge clk) begin
    rst_n <= 1'b1;
    if (cycle != '1) cycle <= cycle + 1'b1;
  end

  nk_ing_if #(.LANES(LANES)) cpl_ing ();
  nk_qwr_if #(.LANES(LANES)) fc ();
  nk_tag_if tag ();
  nk_tmo_if tmo ();
  nk_csr_if #(.LANES(LANES)) csr ();
  cr_rel_t cr_rel;
  err_event_t [LANES-1:0] err;

  assign tag.take = take;
  assign tag.hdr = take_hdr;
  assign tag.orig_req_id = take_orig_req_id;
  assign tag.orig_tag = take_orig_tag;

  assign cpl_ing.valid = in_valid;
  assign cpl_ing.sop = in_sop;
  assign cpl_ing.eop = in_eop;
  assign cpl_ing.data = in_data;
  assign cpl_ing.dw_count = in_dw_count;
  assign cpl_ing.bad = in_bad;
  assign cpl_ing.hdr = in_hdr;
  assign cpl_ing.payload_dw = in_payload_dw;
  assign cpl_ing.reg_hit = '0;
  assign cpl_ing.hdr_err = in_hdr_err;
  assign cpl_ing.hdr_err_type = in_hdr_err_type;
  assign cpl_ing.parity = 1'b0;

  assign csr.req = csr_req;
  assign csr.write = csr_write;
  assign csr.addr = csr_addr;
  assign csr.strb = csr_strb;
  assign csr.wdata = csr_wdata;

  assign tmo.ready = tmo_ready;
  assign fc.ready = 1'b1;

  nk_np_tracker #(
      .REQ_SIDE(SIDE_H),
      .TAGS(TAGS),
      .LANES(LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .cpl_ing(cpl_ing),
      .fc(fc),
      .tag(tag),
      .tmo(tmo),
      .csr(csr),
      .cfg_req(cfg_req),
      .contained(contained),
      .cr_rel(cr_rel),
      .err(err)
  );

  // Assumptions

  // The NP queue takes only an offered tag.
  always_comb begin
    if (rst_n) assume_take_offered : assume (!take || tag.avail);
  end

  // RX framing sends the halves of one TLP back to back, low then high, sop first and eop
  // last. A half between two TLPs may be idle.
  logic in_open;
  logic in_open_after;
  logic [LANES-1:0] open_before;
  logic [LANES-1:0] back_to_back;
  logic [LANES-1:0] sop_first;

  always_comb begin
    in_open_after = in_open;
    for (int lane = 0; lane < LANES; lane++) begin
      open_before[lane] = in_open_after;
      if (in_valid[lane]) in_open_after = !in_eop[lane];
      back_to_back[lane] = !open_before[lane] || (in_valid[lane] && !in_sop[lane]);
      sop_first[lane] = open_before[lane] || !in_valid[lane] || in_sop[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open <= 1'b0;
    end else begin
      in_open <= in_open_after;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_beats_back_to_back : assume (back_to_back == '1);
      assume_sop_first : assume (sop_first == '1);
    end
  end

  // Progress proof: software sets a short timeout (prescale 1 or 2, limit 1 or 2) in the
  // first cycle after reset, while the free list still fills and no tag can be live, and
  // leaves both registers alone afterwards. Completions stop between two TLPs and never
  // resume, and the local request unit always takes timeout requests. Takes after the stop
  // are free only with TAKES_AFTER_STOP, because the bounded engine does not reach the
  // needed depth with them in the time CI gives.
  logic stopped;
  logic [PRESCALE_W-1:0] set_prescale;
  logic [AGE_W-1:0] set_limit;
  logic [CHANNELS-1:0] timeout_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (stop) begin
      stopped <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < CHANNELS; s++) begin
      timeout_write[s] = csr_req[s] && csr_write[s] && csr_addr[s] == BLOCK_QW &&
          csr_strb[s][4:0] != '0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && timeout_write[0]) begin
      set_prescale <= csr_wdata[0][PRESCALE_W-1:0];
      set_limit <= csr_wdata[0][32+:AGE_W];
    end
  end

  if (PROGRESS) begin : g_progress
    always_comb begin
      if (rst_n) begin
        assume_timeout_set : assume (timeout_write[0] == (cycle == 6'd1));
        assume_timeout_host_only : assume (timeout_write[CHANNELS-1:1] == '0);
        if (timeout_write[0]) begin
          assume_timeout_strobes : assume (csr_strb[0][4:0] == 5'b11111);
          assume_short_prescale : assume (csr_wdata[0][PRESCALE_W-1:0] inside {24'd1, 24'd2});
          assume_short_limit : assume (csr_wdata[0][32+:AGE_W] inside {8'd1, 8'd2});
        end
        assume_stop_between_tlps : assume (!stop || in_open == 1'b0);
        assume_no_completion_after_stop : assume (!(stopped || stop) || in_valid == '0);
        assume_no_take_after_stop : assume (TAKES_AFTER_STOP || !stopped || !take);
        assume_requests_taken : assume (tmo_ready);
      end
    end
  end

  logic [2:0] quiet;

  always_ff @(posedge clk) begin
    if (!rst_n || !stopped) begin
      quiet <= '0;
    end else if (quiet != '1) begin
      quiet <= quiet + 1'b1;
    end
  end

  // Tag places

  logic init_active;
  logic [IDX_W-1:0] free_store[TAGS];
  logic [IDX_W-1:0] free_rd_ptr;
  logic [IDX_W:0] free_count;
  logic [TAGS-1:0] live;
  logic [TAGS-1:0] quar;
  logic [TAGS-1:0] filled;
  logic [TAGS-1:0] listed;
  logic [TAGS-1:0] taking;
  logic [TAGS-1:0] allocating;
  logic [TAGS-1:0] releasing;
  logic [TAGS-1:0] releasing_high;
  logic [2:0] passing;

  assign init_active = u_dut.u_alloc.init_active;
  assign free_store = u_dut.u_alloc.free_store;
  assign free_rd_ptr = u_dut.u_alloc.free_rd_ptr;
  assign free_count = u_dut.u_alloc.free_count;
  assign live = u_dut.u_state.live;
  assign quar = u_dut.u_state.quar;

  // free list positions that hold a tag, and the tags they hold
  always_comb begin
    for (int p = 0; p < TAGS; p++) begin
      filled[p] = (IDX_W + 1)'(IDX_W'(p - 32'(free_rd_ptr))) < free_count;
    end
    listed = '0;
    for (int p = 0; p < TAGS; p++) begin
      if (filled[p]) listed[free_store[p]] = 1'b1;
    end
  end

  // Taken and not yet live, or released and not yet back in the list. With two lanes the
  // high half's release of a beat with two has a slot of its own.
  always_comb begin
    taking = '0;
    allocating = '0;
    releasing = '0;
    if (u_dut.u_alloc.take_valid_q) taking[u_dut.u_alloc.take_tag_q] = 1'b1;
    if (u_dut.alloc_valid) allocating[u_dut.alloc_tag] = 1'b1;
    if (u_dut.u_alloc.release_q) releasing[u_dut.u_alloc.release_tag_q] = 1'b1;
  end

  if (LANES > 1) begin : g_high_release
    always_comb begin
      releasing_high = '0;
      if (u_dut.u_alloc.release_second_q) begin
        releasing_high[u_dut.u_alloc.release_second_tag_q] = 1'b1;
      end
    end

    assign passing = 3'(u_dut.u_alloc.take_valid_q) + 3'(u_dut.alloc_valid) +
        3'(u_dut.u_alloc.release_q) + 3'(u_dut.u_alloc.release_second_q);
  end else begin : g_one_release
    assign releasing_high = '0;
    assign passing = 3'(u_dut.u_alloc.take_valid_q) + 3'(u_dut.alloc_valid) +
        3'(u_dut.u_alloc.release_q);
  end

  // Cycles that a live tag has waited since completions stopped and it was last busy,
  // leaving out the cycles in which the expiry candidate is held back for room.
  logic [TAGS-1:0][WAIT_W-1:0] waited;
  logic held;

  assign held = u_dut.u_state.expire_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (!live[t] || u_dut.u_state.busy[t] || !stopped) begin
          waited[t] <= '0;
        end else if (!held && waited[t] != '1) begin
          waited[t] <= waited[t] + 1'b1;
        end
      end
    end
  end

  // Properties

  logic [TAGS-1:0] one_place;
  logic distinct;
  logic [IDX_W-1:0] offer;
  logic init_shape;
  logic [WAIT_W-1:0] bound;
  logic [TAGS-1:0] in_bound;

  // Each tag has exactly one place, written as at least one and no two, to keep the solver
  // away from counting.
  always_comb begin
    for (int t = 0; t < TAGS; t++) begin
      logic [6:0] place;
      place = {listed[t], taking[t], allocating[t], releasing[t], releasing_high[t], live[t],
               quar[t]};
      one_place[t] = place != '0 && (place & (place - 1'b1)) == '0;
    end
  end

  always_comb begin
    distinct = 1'b1;
    for (int p = 0; p < TAGS; p++) begin
      for (int q = p + 1; q < TAGS; q++) begin
        if (filled[p] && filled[q] && free_store[p] == free_store[q]) distinct = 1'b0;
      end
    end
  end

  assign offer = u_dut.tag_offer;

  // the free list fills with tags in order after reset, and nothing else happens meanwhile
  always_comb begin
    init_shape = free_rd_ptr == '0 && free_count == (IDX_W + 1)'(u_dut.u_alloc.init_tag) &&
        live == '0 && quar == '0 && passing == '0;
    for (int p = 0; p < TAGS; p++) begin
      if (IDX_W'(p) < u_dut.u_alloc.init_tag && free_store[p] != IDX_W'(p)) init_shape = 1'b0;
    end
  end

  // Ticks come every prescale cycles and reach the ages a cycle later, the expiry candidate
  // is registered, and the round-robin pick reaches an aged-out tag within TAGS picks,
  // whatever the other tags do.
  assign bound = WAIT_W'(set_limit * set_prescale + set_prescale + TAGS + 4);

  always_comb begin
    for (int t = 0; t < TAGS; t++) in_bound[t] = waited[t] <= bound;
  end

  // tag flags at the match stage, by lane
  logic [LANES-1:0] released_live;
  logic [LANES-1:0] released_unexpired;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      released_live[lane] = !u_dut.release_valid[lane] || live[u_dut.state_tag[lane]];
      released_unexpired[lane] = !u_dut.release_valid[lane] || !u_dut.expire_valid ||
          u_dut.state_tag[lane] != u_dut.expire_tag;
    end
  end

  always_comb begin
    if (rst_n) begin
      // tag flags at the match and expiry stages
      release_of_live_tag : assert (released_live == '1);
      expiry_of_live_tag : assert (!u_dut.expire_valid || live[u_dut.expire_tag]);
      unquarantine_of_quarantined_tag : assert (!u_dut.unquar_valid || quar[u_dut.unquar_tag]);
      release_expiry_apart : assert (released_unexpired == '1);
      busy_tags_live : assert ((u_dut.u_state.busy & ~live) == '0);
      candidates_consistent :
      assert (
          (!u_dut.expire_valid || u_dut.u_state.expire_cand_valid) &&
          (!u_dut.unquar_valid || u_dut.u_state.unquar_cand_valid) &&
          u_dut.u_state.expire_cand_bit == (u_dut.u_state.expire_cand_valid ?
          TAGS'(1) << u_dut.u_state.expire_cand : '0) &&
          u_dut.u_state.unquar_cand_bit == (u_dut.u_state.unquar_cand_valid ?
          TAGS'(1) << u_dut.u_state.unquar_cand : '0));

      if (!PROGRESS) begin
        // ownership
        tag_one_place : assert (init_active || one_place == '1);
        free_list_unique : assert (distinct);
        take_gets_free_tag :
        assert (!take ||
            (free_count != '0 && !live[offer] && !quar[offer] && !taking[offer] &&
             !allocating[offer] && !releasing[offer] && !releasing_high[offer]));
        free_list_pointers :
        assert (free_count <= (IDX_W + 1)'(TAGS) &&
            u_dut.u_alloc.free_wr_ptr == free_rd_ptr + IDX_W'(free_count));
        free_list_init : assert (!init_active || init_shape);
        tag_total :
        assert (init_active || 32'(free_count) + 32'(passing) + $countones(
            live
        ) + $countones(
            quar
        ) == TAGS);
      end else begin
        // progress once completions stop
        live_tag_timeout_bound : assert (in_bound == '1);
        quiet_match_stage :
        assert (quiet != '1 ||
            (!u_dut.release_valid && !u_dut.commit_valid && u_dut.u_state.busy == '0));
      end
    end
  end

  // Two completion lanes. Each half's header reaches the match stage three cycles after
  // ingress, and the high half's fields are delayed here to check its decision there.
  if (LANES > 1) begin : g_two_lanes
    logic [2:0] hdr_err_q;
    logic [2:0][2:0] status_q;
    logic [2:0] has_data_q;
    logic [2:0][11:0] byte_count_q;
    logic [2:0][LA_W-1:0] lower_addr_q;
    logic [2:0][10:0] payload_dw_q;

    always_ff @(posedge clk) begin
      hdr_err_q <= {hdr_err_q[1:0], in_hdr_err[1]};
      status_q <= {status_q[1:0], in_hdr[1].cpl_status};
      has_data_q <= {has_data_q[1:0], in_hdr[1].has_data};
      byte_count_q <= {byte_count_q[1:0], in_hdr[1].byte_count};
      lower_addr_q <= {lower_addr_q[1:0], in_hdr[1].lower_addr};
      payload_dw_q <= {payload_dw_q[1:0], in_payload_dw[1]};
    end

    // The high half's completion continues its request from where the low half's advance
    // left it: it carries data, its byte count is what is still owed, its lower address is
    // the next byte's and it covers fewer than four bytes beyond the last byte owed.
    logic [BC_W-1:0] owed;
    logic [BC_W:0] covered;
    logic continues;

    assign owed = (byte_count_q[2] == '0) ? BC_W'(4096) : BC_W'(byte_count_q[2]);
    assign covered = (BC_W + 1)'({payload_dw_q[2], 2'b00}) - (BC_W + 1)'(lower_addr_q[2][1:0]);
    assign continues = has_data_q[2] && payload_dw_q[2] != '0 &&
        covered < (BC_W + 1)'(owed) + (BC_W + 1)'(4) &&
        owed == u_dut.commit_progress[0].byte_count &&
        lower_addr_q[2] == u_dut.commit_progress[0].lower_addr;

    logic high_head;
    logic low_advanced;
    logic low_released;
    logic [LANES-1:0] advanced_live;
    logic [LANES-1:0] expiry_late;

    assign high_head = u_dut.u_match.head_beat[1] && u_dut.head_tag[1] == u_dut.state_tag[0];
    assign low_advanced = u_dut.commit_valid[0] && high_head && u_dut.u_match.checked[1] &&
        status_q[2] == CPL_SC;
    assign low_released = u_dut.release_valid[0] && high_head && !hdr_err_q[2];

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        advanced_live[lane] = !u_dut.commit_valid[lane] || live[u_dut.state_tag[lane]] &&
            !(u_dut.expire_valid && u_dut.state_tag[lane] == u_dut.expire_tag);
        expiry_late[lane] = !u_dut.expire_valid ||
            !(u_dut.u_match.head_beat[lane] && u_dut.u_match.checked[lane] &&
              u_dut.head_tag[lane] == u_dut.expire_tag) || u_dut.u_match.is_late[lane];
      end
    end

    always_comb begin
      if (rst_n) begin
        release_once :
        assert (!(u_dut.release_valid[0] && u_dut.release_valid[1] &&
                  u_dut.state_tag[0] == u_dut.state_tag[1]));
      end
      if (rst_n && !PROGRESS) begin
        high_continues_advance : assert (!low_advanced || u_dut.u_match.is_fwd[1] == continues);
        high_unexpected_after_release :
        assert (!low_released ||
            (u_dut.u_match.is_unexp[1] && u_dut.u_match.event_valid[1] &&
             u_dut.u_match.event_type[1] == ERR_CPL_UNEXPECTED));
        expiry_between_beats : assert (expiry_late == '1);

        // supporting invariants
        advance_of_live_tag : assert (advanced_live == '1);
        live_not_quarantined : assert ((live & quar) == '0);
        release_slots_in_order :
        assert (!u_dut.u_alloc.release_second_q || u_dut.u_alloc.release_q);
      end
    end

    always_comb begin
      if (rst_n && !init_active && !PROGRESS) begin
        cover_two_releases : cover (u_dut.release_valid == '1);
        cover_advance_then_release :
        cover (u_dut.commit_valid[0] && u_dut.release_valid[1] &&
               u_dut.state_tag[0] == u_dut.state_tag[1]);
        cover_unexpected_after_release : cover (low_released && u_dut.u_match.is_unexp[1]);
        cover_expiry_both_halves :
        cover (u_dut.expire_valid && u_dut.u_match.head_beat == '1 &&
               u_dut.head_tag[0] == u_dut.expire_tag && u_dut.head_tag[1] == u_dut.expire_tag &&
               u_dut.u_match.is_late == '1);
      end
    end
  end

  // Reachability of the cases above

  always_comb begin
    if (rst_n && !init_active) begin
      if (!PROGRESS) begin
        cover_release : cover (u_dut.release_valid);
        cover_unquarantine : cover (u_dut.unquar_valid);
        cover_all_taken : cover (free_count == '0);
      end else begin
        cover_expiry_after_stop : cover (stopped && u_dut.expire_valid);
        // a tag that waits behind other tags' expiries after the stop
        cover_wait_behind_others :
        cover (stopped && u_dut.expire_valid && waited[u_dut.expire_tag] >= WAIT_W'(
               set_limit * set_prescale + set_prescale + 4));
      end
    end
  end

endmodule

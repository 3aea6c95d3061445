// Proof harness of the non-posted tracker at 16 tags
module nk_np_tracker_formal
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    // 0: tag ownership, 1: timeout progress once completions stop
    parameter bit PROGRESS = 1'b0,
    parameter bit TAKES_AFTER_STOP = 1'b0,
    localparam int unsigned TAGS = 16,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,

    // NP queue head
    input logic take,
    input logic [HDR_W-1:0] take_hdr,
    input logic [15:0] take_orig_req_id,
    input logic [PCIE_TAG_W-1:0] take_orig_tag,

    // completion beats from RX framing
    input logic in_valid,
    input logic in_sop,
    input logic in_eop,
    input logic [DATA_W-1:0] in_data,
    input logic [DW_CNT_W-1:0] in_dw_count,
    input logic in_bad,
    input tlp_hdr_t in_hdr,
    input logic [10:0] in_payload_dw,
    input logic in_hdr_err,
    input err_type_e in_hdr_err_type,

    // register bus and the rest
    input logic [NUM_SIDES-1:0] csr_req,
    input logic [NUM_SIDES-1:0] csr_write,
    input logic [NUM_SIDES-1:0][CSR_QW_ADDR_W-1:0] csr_addr,
    input logic [NUM_SIDES-1:0][7:0] csr_strb,
    input logic [NUM_SIDES-1:0][63:0] csr_wdata,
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

  nk_ing_if cpl_ing ();
  nk_qwr_if fc ();
  nk_tag_if tag ();
  nk_tmo_if tmo ();
  nk_csr_if csr ();
  cr_rel_t cr_rel;
  err_event_t err;

  assign tag.take = take;
  assign tag.hdr = take_hdr;
  assign tag.orig_req_id = take_orig_req_id;
  assign tag.orig_tag = take_orig_tag;

  assign cpl_ing.valid[0] = in_valid;
  assign cpl_ing.sop[0] = in_sop;
  assign cpl_ing.eop[0] = in_eop;
  assign cpl_ing.data[0] = in_data;
  assign cpl_ing.dw_count[0] = in_dw_count;
  assign cpl_ing.bad[0] = in_bad;
  assign cpl_ing.hdr[0] = in_hdr;
  assign cpl_ing.payload_dw[0] = in_payload_dw;
  assign cpl_ing.reg_hit[0] = 1'b0;
  assign cpl_ing.hdr_err[0] = in_hdr_err;
  assign cpl_ing.hdr_err_type[0] = in_hdr_err_type;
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
      .TAGS(TAGS)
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

  // RX framing sends the beats of one TLP back to back, sop first and eop last.
  logic in_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_open <= 1'b0;
    end else if (in_valid) begin
      in_open <= !in_eop;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_beats_back_to_back : assume (!in_open || (in_valid && !in_sop));
      assume_sop_first : assume (in_open || !in_valid || in_sop);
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
  logic [NUM_SIDES-1:0] timeout_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped <= 1'b0;
    end else if (stop) begin
      stopped <= 1'b1;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_SIDES; s++) begin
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
        assume_timeout_host_only : assume (!timeout_write[1]);
        if (timeout_write[0]) begin
          assume_timeout_strobes : assume (csr_strb[0][4:0] == 5'b11111);
          assume_short_prescale : assume (csr_wdata[0][PRESCALE_W-1:0] inside {24'd1, 24'd2});
          assume_short_limit : assume (csr_wdata[0][32+:AGE_W] inside {8'd1, 8'd2});
        end
        assume_stop_between_tlps : assume (!stop || in_open == 1'b0);
        assume_no_completion_after_stop : assume (!(stopped || stop) || !in_valid);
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

  // taken and not yet live, or released and not yet back in the list
  always_comb begin
    taking = '0;
    allocating = '0;
    releasing = '0;
    if (u_dut.u_alloc.take_valid_q) taking[u_dut.u_alloc.take_tag_q] = 1'b1;
    if (u_dut.alloc_valid) allocating[u_dut.alloc_tag] = 1'b1;
    if (u_dut.u_alloc.release_q) releasing[u_dut.u_alloc.release_tag_q] = 1'b1;
  end

  assign passing = 3'(u_dut.u_alloc.take_valid_q) + 3'(u_dut.alloc_valid) +
      3'(u_dut.u_alloc.release_q);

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
      logic [5:0] place;
      place = {listed[t], taking[t], allocating[t], releasing[t], live[t], quar[t]};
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

  always_comb begin
    if (rst_n) begin
      // tag flags at the match and expiry stages
      release_of_live_tag : assert (!u_dut.release_valid || live[u_dut.state_tag]);
      expiry_of_live_tag : assert (!u_dut.expire_valid || live[u_dut.expire_tag]);
      unquarantine_of_quarantined_tag : assert (!u_dut.unquar_valid || quar[u_dut.unquar_tag]);
      release_expiry_apart :
      assert (!u_dut.release_valid || !u_dut.expire_valid || u_dut.state_tag != u_dut.expire_tag);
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
             !allocating[offer] && !releasing[offer]));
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

  // Reachability of the cases above

  always_comb begin
    if (rst_n && !init_active) begin
      if (!PROGRESS) begin
        cover_release : cover (u_dut.release_valid);
        cover_unquarantine : cover (u_dut.unquar_valid);
        cover_all_taken : cover (free_count == '0);
      end else begin
        cover_expiry_after_stop : cover (stopped && u_dut.expire_valid);
      end
    end
  end

endmodule

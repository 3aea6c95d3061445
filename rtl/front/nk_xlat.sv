// Window translation and request routing of one side. Every beat goes through five register
// stages: the address is compared against all windows in two 32-bit halves, the lowest hit is
// selected with its offset (or its segment in segment mode), the translated address is added
// in pieces over the last two stages, and the last stage rewrites the header and routes the
// TLP. The requester-ID and PASID tables are looked up beside the windows. Window registers
// change only through a commit that reaches each stage one cycle after the one before. In the
// x16 build each half of the beat has its own copy of the pipeline, and both read the same
// window and table registers, so the two TLPs of a beat always see the same state.

// cfg_own belongs to the fixed port list and is not needed here
// verilog_format: off
`pragma diagnostic push
`pragma diagnostic ignore="-Wunused-port"
// verilog_format: on
module nk_xlat
  import nk_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit SEGMENT_EN = 1'b1,
    parameter bit TRACK_EN = 1'b0,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_ing_if.dst ing,
    // only the peer's ID and bus master enable are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_side_t cfg_own,
    input cfg_side_t cfg_peer,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic peer_contained,
    nk_csr_if.slave csr,
    nk_qwr_if.src fp,
    nk_npwr_if.src np,
    nk_reg_if.src regs,
    nk_lreq_if.src lreq,
    nk_desc_if.src desc,
    output cr_rel_t cr_rel,
    output err_event_t [LANES-1:0] err,
    output cnt_event_t [LANES-1:0] cnt
);

  localparam int unsigned PAGE_W = ADDR_W - PAGE_SHIFT;
  localparam int unsigned LO_PAGE_W = 32 - PAGE_SHIFT;
  localparam int unsigned HI_PAGE_W = PAGE_W - LO_PAGE_W;
  // the upper half of the high add is formed in S4 for both carries
  localparam int unsigned HI_UP_W = HI_PAGE_W / 2;
  // the compares split the 52-bit page number into 32 low and 20 high bits
  localparam int unsigned CMP_LO_W = 32;
  localparam int unsigned CMP_HI_W = PAGE_W - CMP_LO_W;
  localparam int unsigned CMP_SPLIT = PAGE_SHIFT + CMP_LO_W;
  localparam int unsigned CHUNK_W = CMP_LO_W / 2;
  localparam int unsigned HI_CHUNK_W = CMP_HI_W / 2;
  localparam int unsigned SEG_SHIFT_MIN = 12;
  localparam int unsigned SEG_SHIFT_MAX = 40;
  // pipe_busy looks at the input, S1 to S4 and the route output
  localparam int unsigned BUSY_STAGES = 6;
  localparam int unsigned REL_DATA_MAX = 127;
  localparam int unsigned OWED_W = CR_DATA_W + LANES;

  // one beat with the header fields that travel with it
  typedef struct packed {
    logic sop;
    logic eop;
    logic [DATA_W-1:0] data;
    logic [DW_CNT_W-1:0] dw_count;
    logic bad;
    tlp_hdr_t hdr;
    logic [10:0] payload_dw;
    logic reg_hit;
    logic hdr_err;
    err_type_e hdr_err_type;
    logic [MAX_GUESTS-1:0] parity;
    logic [MAX_GUESTS-1:0] track_en;
    logic mwr;
    logic pfx_valid;
    logic [PFX_W-1:0] pfx;
  } beat_t;

  // committed windows and tables
  logic [NUM_WIN-1:0][CMP_LO_W-1:0] s1_base_lo;
  logic [NUM_WIN-1:0][CMP_LO_W-1:0] s1_limit_lo;
  logic [NUM_WIN-1:0][CMP_HI_W-1:0] s1_base_hi;
  logic [NUM_WIN-1:0][CMP_HI_W-1:0] s2_limit_hi;
  logic [NUM_WIN-1:0] s2_enable;
  logic [NUM_WIN-1:0] s3_tracked;
  logic [NUM_WIN-1:0][GUEST_W-1:0] s3_guest;
  logic s3_seg_en;
  logic [5:0] s3_seg_shift;
  logic [NUM_WIN-1:0][PAGE_W-1:0] s4_xlat;
  logic [NUM_SEG-1:0] seg_valid;
  logic [NUM_SEG-1:0][PAGE_W-1:0] seg_base;
  logic [NUM_RID-1:0] rid_valid;
  logic [NUM_RID-1:0][15:0] rid_src;
  logic [NUM_RID-1:0][15:0] rid_xlat;
  logic rid_en;
  logic [NUM_PASID-1:0] pasid_valid;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_src;
  logic [NUM_PASID-1:0][15:0] pasid_rid;
  logic [NUM_PASID-1:0][PASID_W-1:0] pasid_xlat;
  logic [NUM_PASID-1:0][GUEST_W-1:0] pasid_guest;
  logic pasid_en;

  nk_xlat_regs #(
      .SIDE(SIDE),
      .SEGMENT_EN(SEGMENT_EN),
      .TRACK_EN(TRACK_EN),
      .LANES(LANES)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .csr(csr),
      .s1_base_lo(s1_base_lo),
      .s1_limit_lo(s1_limit_lo),
      .s1_base_hi(s1_base_hi),
      .s2_limit_hi(s2_limit_hi),
      .s2_enable(s2_enable),
      .s3_tracked(s3_tracked),
      .s3_guest(s3_guest),
      .s3_seg_en(s3_seg_en),
      .s3_seg_shift(s3_seg_shift),
      .s4_xlat(s4_xlat),
      .seg_valid(seg_valid),
      .seg_base(seg_base),
      .rid_valid(rid_valid),
      .rid_src(rid_src),
      .rid_xlat(rid_xlat),
      .rid_en(rid_en),
      .pasid_valid(pasid_valid),
      .pasid_src(pasid_src),
      .pasid_rid(pasid_rid),
      .pasid_xlat(pasid_xlat),
      .pasid_guest(pasid_guest),
      .pasid_en(pasid_en)
  );

  // A half that does not start a TLP takes the kind and snapshots of the sop before it in
  // ingress order: the lower half of this beat, or the last sop of an earlier beat.
  logic in_mwr_hold;
  logic [MAX_GUESTS-1:0] in_parity_hold;
  logic [MAX_GUESTS-1:0] in_track_en_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_mwr_hold <= 1'b0;
      in_parity_hold <= '0;
      in_track_en_hold <= '0;
    end else begin
      in_mwr_hold <= g_lane[LANES-1].last_mwr;
      in_parity_hold <= g_lane[LANES-1].last_parity;
      in_track_en_hold <= g_lane[LANES-1].last_track_en;
    end
  end

  // per lane and stage, for pipe_busy
  logic [LANES-1:0][BUSY_STAGES-1:0] stage_mwr;
  logic [LANES-1:0][BUSY_STAGES-1:0][MAX_GUESTS-1:0] stage_parity;

  // the route's state of the TLP in the last half of the beat before
  logic fwd_hold;
  logic trk_hold;
  logic [KEY_W-1:0] key_hold;
  logic [PAGE_IDX_W-1:0] page_hold;
  logic parity_hold;
  logic [GUEST_W-1:0] guest_hold;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fwd_hold <= 1'b0;
      trk_hold <= 1'b0;
      parity_hold <= 1'b0;
      guest_hold <= '0;
    end else begin
      fwd_hold <= g_lane[LANES-1].fwd_now;
      trk_hold <= g_lane[LANES-1].trk_now;
      parity_hold <= g_lane[LANES-1].parity_now;
      guest_hold <= g_lane[LANES-1].guest_now;
    end
  end

  always_ff @(posedge clk) begin
    key_hold  <= g_lane[LANES-1].key_now;
    page_hold <= g_lane[LANES-1].page_now;
  end

  // credit releases of each half
  logic [LANES-1:0][1:0] rel_p_hdr;
  logic [LANES-1:0][1:0] rel_np_hdr;
  logic [LANES-1:0] rel_p_data;
  logic [LANES-1:0] rel_np_data;
  logic [LANES-1:0][CR_DATA_W-1:0] rel_data_cr;

  // The lowest matching entry is found by a tree of pairs in which the lower one wins. The
  // requester ID reaches all 32 compares with a large fan-out, and a carry-style search for
  // the lowest bit after them does not fit in the cycle.
  function automatic logic [15:0] lowest_rid(input logic [NUM_RID-1:0] match,
                                             input logic [NUM_RID-1:0][15:0] xlat);
    logic [NUM_RID-1:0] any;
    logic [NUM_RID-1:0][15:0] value;
    any   = match;
    value = xlat;
    for (int width = NUM_RID; width > 1; width = width / 2) begin
      for (int i = 0; i < width / 2; i++) begin
        value[i] = any[2*i] ? value[2*i] : value[2*i+1];
        any[i]   = any[2*i] || any[2*i+1];
      end
    end
    return any[0] ? value[0] : 16'h0;
  endfunction

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic in_valid;
    beat_t in_beat;
    logic own_mwr;
    logic prev_mwr;
    logic [MAX_GUESTS-1:0] prev_parity;
    logic [MAX_GUESTS-1:0] prev_track_en;
    logic last_mwr;
    logic [MAX_GUESTS-1:0] last_parity;
    logic [MAX_GUESTS-1:0] last_track_en;
    logic prev_fwd;
    logic prev_trk;
    logic [KEY_W-1:0] prev_key;
    logic [PAGE_IDX_W-1:0] prev_page;
    logic prev_route_parity;
    logic [GUEST_W-1:0] prev_guest;
    logic fwd_now;
    logic trk_now;
    logic [KEY_W-1:0] key_now;
    logic [PAGE_IDX_W-1:0] page_now;
    logic parity_now;
    logic [GUEST_W-1:0] guest_now;

    if (lane == 0) begin : g_first
      assign prev_mwr = in_mwr_hold;
      assign prev_parity = in_parity_hold;
      assign prev_track_en = in_track_en_hold;
      assign prev_fwd = fwd_hold;
      assign prev_trk = trk_hold;
      assign prev_key = key_hold;
      assign prev_page = page_hold;
      assign prev_route_parity = parity_hold;
      assign prev_guest = guest_hold;
    end else begin : g_next
      assign prev_mwr = g_lane[lane-1].last_mwr;
      assign prev_parity = g_lane[lane-1].last_parity;
      assign prev_track_en = g_lane[lane-1].last_track_en;
      assign prev_fwd = g_lane[lane-1].fwd_now;
      assign prev_trk = g_lane[lane-1].trk_now;
      assign prev_key = g_lane[lane-1].key_now;
      assign prev_page = g_lane[lane-1].page_now;
      assign prev_route_parity = g_lane[lane-1].parity_now;
      assign prev_guest = g_lane[lane-1].guest_now;
    end

    assign in_valid = ing.valid[lane];
    assign own_mwr = (ing.hdr[lane].kind == TK_MWR);
    assign last_mwr = (ing.valid[lane] && ing.sop[lane]) ? own_mwr : prev_mwr;
    assign last_parity = (ing.valid[lane] && ing.sop[lane]) ? ing.parity : prev_parity;
    assign last_track_en = (ing.valid[lane] && ing.sop[lane]) ? ing.track_en : prev_track_en;

    always_comb begin
      in_beat.sop = ing.sop[lane];
      in_beat.eop = ing.eop[lane];
      in_beat.data = ing.data[lane];
      in_beat.dw_count = ing.dw_count[lane];
      in_beat.bad = ing.bad[lane];
      in_beat.hdr = ing.hdr[lane];
      in_beat.payload_dw = ing.payload_dw[lane];
      in_beat.reg_hit = ing.reg_hit[lane];
      in_beat.hdr_err = ing.hdr_err[lane];
      in_beat.hdr_err_type = ing.hdr_err_type[lane];
      in_beat.parity = ing.sop[lane] ? ing.parity : prev_parity;
      in_beat.track_en = ing.sop[lane] ? ing.track_en : prev_track_en;
      in_beat.mwr = ing.sop[lane] ? own_mwr : prev_mwr;
      in_beat.pfx_valid = ing.pfx_valid[lane];
      in_beat.pfx = ing.pfx[lane];
    end

    // PASID lookup over S1 and S2
    logic st2_pasid_en;
    logic st2_pasid_hit;
    logic [PASID_W-1:0] st2_pasid_new;
    logic [GUEST_W-1:0] st2_pasid_guest;

    nk_xlat_pasid u_pasid (
        .clk(clk),
        .rst_n(rst_n),
        .pasid_valid(pasid_valid),
        .pasid_src(pasid_src),
        .pasid_rid(pasid_rid),
        .pasid_xlat(pasid_xlat),
        .pasid_guest(pasid_guest),
        .pasid_en(pasid_en),
        .req_id(in_beat.hdr.req_id),
        .pasid(in_beat.pfx[PASID_W-1:0]),
        .st2_en(st2_pasid_en),
        .st2_hit(st2_pasid_hit),
        .st2_pasid(st2_pasid_new),
        .st2_guest(st2_pasid_guest)
    );

    // S1: base subtracts and low limit compare, requester-ID lookup
    logic st1_valid;
    beat_t st1;
    logic [NUM_WIN-1:0][CMP_LO_W-1:0] st1_diff_lo;
    logic [NUM_WIN-1:0][1:0] st1_borrow_lo;
    logic [NUM_WIN-1:0] st1_le_lo;
    logic [NUM_WIN-1:0][CMP_HI_W-1:0] st1_diff_hi;
    logic [NUM_WIN-1:0][1:0] st1_borrow_hi;
    logic st1_rid_en;
    logic st1_rid_hit;
    logic [15:0] st1_rid_new;

    logic [NUM_WIN-1:0][CMP_LO_W-1:0] s1_diff_lo;
    logic [NUM_WIN-1:0][1:0] s1_borrow_lo;
    logic [NUM_WIN-1:0] s1_le_lo;
    logic [NUM_WIN-1:0][CMP_HI_W-1:0] s1_diff_hi;
    logic [NUM_WIN-1:0][1:0] s1_borrow_hi;
    logic [NUM_RID-1:0] s1_rid_match;
    logic [15:0] s1_rid_new;

    // Both halves of the base subtraction are done here, each as two chunks with their own
    // borrow, because the address bits arrive with a large fan-out. S2 passes the borrows up
    // through the chunks, which then needs only zero detects and decrements there.
    always_comb begin
      for (int w = 0; w < NUM_WIN; w++) begin
        for (int c = 0; c < 2; c++) begin
          {s1_borrow_lo[w][c], s1_diff_lo[w][c*CHUNK_W+:CHUNK_W]} =
              {1'b0, in_beat.hdr.addr[PAGE_SHIFT+c*CHUNK_W+:CHUNK_W]} -
              {1'b0, s1_base_lo[w][c*CHUNK_W+:CHUNK_W]};
        end
        {s1_borrow_hi[w][0], s1_diff_hi[w][HI_CHUNK_W-1:0]} =
            {1'b0, in_beat.hdr.addr[CMP_SPLIT+:HI_CHUNK_W]} - {1'b0, s1_base_hi[w][HI_CHUNK_W-1:0]};
        {s1_borrow_hi[w][1], s1_diff_hi[w][CMP_HI_W-1:HI_CHUNK_W]} =
            {1'b0, in_beat.hdr.addr[ADDR_W-1:CMP_SPLIT+HI_CHUNK_W]} -
            {1'b0, s1_base_hi[w][CMP_HI_W-1:HI_CHUNK_W]};
        s1_le_lo[w] = (in_beat.hdr.addr[CMP_SPLIT-1:PAGE_SHIFT] <= s1_limit_lo[w]);
      end
      for (int i = 0; i < NUM_RID; i++) begin
        s1_rid_match[i] = rid_valid[i] && (rid_src[i] == in_beat.hdr.req_id);
      end
      s1_rid_new = lowest_rid(s1_rid_match, rid_xlat);
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        st1_valid <= 1'b0;
      end else begin
        st1_valid <= in_valid;
      end
    end

    always_ff @(posedge clk) begin
      st1 <= in_beat;
      st1_diff_lo <= s1_diff_lo;
      st1_borrow_lo <= s1_borrow_lo;
      st1_le_lo <= s1_le_lo;
      st1_diff_hi <= s1_diff_hi;
      st1_borrow_hi <= s1_borrow_hi;
      st1_rid_en <= rid_en;
      st1_rid_hit <= (s1_rid_match != '0);
      st1_rid_new <= s1_rid_new;
    end

    // S2: borrows through the chunks, hit vector
    logic st2_valid;
    beat_t st2;
    logic [NUM_WIN-1:0][PAGE_W-1:0] st2_offset;
    logic [NUM_WIN-1:0] st2_hit;
    logic st2_rid_en;
    logic st2_rid_hit;
    logic [15:0] st2_rid_new;

    logic [NUM_WIN-1:0][CMP_LO_W-1:0] s2_diff_lo;
    logic [NUM_WIN-1:0] s2_borrow_lo;
    logic [NUM_WIN-1:0] s2_borrow_mid;
    logic [NUM_WIN-1:0][CMP_HI_W-1:0] s2_diff_hi;
    logic [NUM_WIN-1:0] s2_borrow_hi;
    logic [NUM_WIN-1:0] s2_hit;

    always_comb begin
      for (int w = 0; w < NUM_WIN; w++) begin
        // upper chunk less the lower chunk's borrow, which passes on only through a zero chunk
        s2_diff_lo[w] = {
          st1_diff_lo[w][CMP_LO_W-1:CHUNK_W] - CHUNK_W'(st1_borrow_lo[w][0]),
          st1_diff_lo[w][CHUNK_W-1:0]
        };
        s2_borrow_lo[w] = st1_borrow_lo[w][1] ||
            (st1_borrow_lo[w][0] && st1_diff_lo[w][CMP_LO_W-1:CHUNK_W] == '0);
        s2_borrow_mid[w] = st1_borrow_hi[w][0] ||
            (s2_borrow_lo[w] && st1_diff_hi[w][HI_CHUNK_W-1:0] == '0);
        s2_diff_hi[w] = {
          st1_diff_hi[w][CMP_HI_W-1:HI_CHUNK_W] - (CMP_HI_W - HI_CHUNK_W)'(s2_borrow_mid[w]),
          st1_diff_hi[w][HI_CHUNK_W-1:0] - HI_CHUNK_W'(s2_borrow_lo[w])
        };
        s2_borrow_hi[w] = st1_borrow_hi[w][1] ||
            (s2_borrow_mid[w] && st1_diff_hi[w][CMP_HI_W-1:HI_CHUNK_W] == '0);
        s2_hit[w] = s2_enable[w] && !s2_borrow_hi[w] &&
            ((st1.hdr.addr[ADDR_W-1:CMP_SPLIT] < s2_limit_hi[w]) ||
             (st1.hdr.addr[ADDR_W-1:CMP_SPLIT] == s2_limit_hi[w] && st1_le_lo[w]));
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        st2_valid <= 1'b0;
      end else begin
        st2_valid <= st1_valid;
      end
    end

    always_ff @(posedge clk) begin
      st2 <= st1;
      for (int w = 0; w < NUM_WIN; w++) st2_offset[w] <= {s2_diff_hi[w], s2_diff_lo[w]};
      st2_hit <= s2_hit;
      st2_rid_en <= st1_rid_en;
      st2_rid_hit <= st1_rid_hit;
      st2_rid_new <= st1_rid_new;
    end

    // S3: lowest hit, its offset, segment index of window 0
    logic st3_valid;
    beat_t st3;
    logic st3_any_hit;
    logic [WIN_IDX_W-1:0] st3_win;
    logic st3_use_seg;
    logic st3_seg_oor;
    logic [NUM_SEG-1:0] st3_seg_sel;
    logic [NUM_WIN-1:0] st3_win_sel;
    logic [PAGE_W-1:0] st3_offset;
    logic st3_tracked;
    logic [GUEST_W-1:0] st3_guest;
    logic st3_pasid_en;
    logic st3_pasid_hit;
    logic [PASID_W-1:0] st3_pasid_new;
    logic st3_rid_en;
    logic st3_rid_hit;
    logic [15:0] st3_rid_new;

    logic [NUM_WIN-1:0] s3_first;
    logic [WIN_IDX_W-1:0] s3_win;
    logic s3_any_hit;
    logic [PAGE_W-1:0] s3_offset_win;
    logic [5:0] s3_shift_rel;
    logic [PAGE_W-1:0] s3_in_seg_mask;
    logic [PAGE_W-1:0] s3_above_mask;
    logic [SEG_IDX_W-1:0] s3_seg_shifted;
    logic s3_use_seg;
    logic [GUEST_W-1:0] s3_guest_win;

    nk_prio_enc #(
        .N(NUM_WIN)
    ) u_win_enc (
        .req  (st2_hit),
        .found(s3_any_hit),
        .index(s3_win)
    );

    always_comb begin
      s3_first = st2_hit & (~st2_hit + 1'b1);
      s3_offset_win = '0;
      s3_guest_win = '0;
      for (int w = 0; w < NUM_WIN; w++) begin
        s3_offset_win |= s3_first[w] ? st2_offset[w] : '0;
        s3_guest_win |= s3_first[w] ? s3_guest[w] : '0;
      end

      // S counts bytes; the offset here is in pages, so the page shift comes off
      if (s3_seg_shift < 6'(SEG_SHIFT_MIN)) s3_shift_rel = '0;
      else if (s3_seg_shift > 6'(SEG_SHIFT_MAX)) s3_shift_rel = 6'(SEG_SHIFT_MAX - SEG_SHIFT_MIN);
      else s3_shift_rel = s3_seg_shift - 6'(SEG_SHIFT_MIN);
      s3_in_seg_mask = ~({PAGE_W{1'b1}} << s3_shift_rel);
      s3_above_mask = {PAGE_W{1'b1}} << (s3_shift_rel + 6'(SEG_IDX_W));
      s3_seg_shifted = SEG_IDX_W'(st2_offset[0] >> s3_shift_rel);
      s3_use_seg = SEGMENT_EN && s3_seg_en && s3_first[0];
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        st3_valid <= 1'b0;
      end else begin
        st3_valid <= st2_valid;
      end
    end

    always_ff @(posedge clk) begin
      st3 <= st2;
      st3_any_hit <= s3_any_hit;
      st3_win <= s3_win;
      st3_use_seg <= s3_use_seg;
      st3_seg_oor <= (st2_offset[0] & s3_above_mask) != '0;
      st3_seg_sel <= s3_use_seg ? NUM_SEG'(1) << s3_seg_shifted : '0;
      st3_win_sel <= s3_use_seg ? '0 : (s3_first | NUM_WIN'(!s3_any_hit));
      st3_offset <= s3_use_seg ? (st2_offset[0] & s3_in_seg_mask) : s3_offset_win;
      st3_tracked <= TRACK_EN && ((s3_first & s3_tracked) != '0);
      st3_guest <= (st2.pfx_valid && st2_pasid_en && st2_pasid_hit) ? st2_pasid_guest : s3_guest_win;
      st3_pasid_en <= st2_pasid_en;
      st3_pasid_hit <= st2_pasid_hit;
      st3_pasid_new <= st2_pasid_new;
      st3_rid_en <= st2_rid_en;
      st3_rid_hit <= st2_rid_hit;
      st3_rid_new <= st2_rid_new;
    end

    // S4: segment entry or window base, low half of the add
    logic st4_valid;
    beat_t st4;
    logic st4_miss;
    logic [WIN_IDX_W-1:0] st4_win;
    logic [LO_PAGE_W-1:0] st4_sum_lo;
    logic st4_carry;
    logic [HI_PAGE_W-1:0] st4_base_hi;
    logic [HI_PAGE_W-1:0] st4_offset_hi;
    logic [HI_UP_W-1:0] st4_sum_up;
    logic [HI_UP_W-1:0] st4_sum_up_inc;
    logic st4_tracked;
    logic [GUEST_W-1:0] st4_guest;
    logic st4_pasid_en;
    logic st4_pasid_hit;
    logic [PASID_W-1:0] st4_pasid_new;
    logic st4_rid_en;
    logic st4_rid_hit;
    logic [15:0] st4_rid_new;

    logic [PAGE_W-1:0] s4_seg_base;
    logic [PAGE_W-1:0] s4_base;
    logic s4_seg_valid;

    // The segment and the window are selected one-hot, decoded in S3, and at most one of the
    // two selects has a bit set. So the base is a single AND-OR over all of them, with no index
    // bit and no choice between segment and window ahead of the add.
    always_comb begin
      s4_seg_base = '0;
      for (int s = 0; s < NUM_SEG; s++) begin
        s4_seg_base |= st3_seg_sel[s] ? seg_base[s] : '0;
      end
      s4_base = SEGMENT_EN ? s4_seg_base : '0;
      for (int w = 0; w < NUM_WIN; w++) begin
        s4_base |= st3_win_sel[w] ? s4_xlat[w] : '0;
      end
      s4_seg_valid = !(SEGMENT_EN && st3_use_seg) || (st3_seg_sel & seg_valid) != '0;
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        st4_valid <= 1'b0;
      end else begin
        st4_valid <= st3_valid;
      end
    end

    always_ff @(posedge clk) begin
      st4 <= st3;
      st4_miss <= !st3_any_hit || (st3_use_seg && (st3_seg_oor || !s4_seg_valid));
      st4_win <= st3_win;
      {st4_carry, st4_sum_lo} <= {1'b0, s4_base[LO_PAGE_W-1:0]} + {1'b0, st3_offset[LO_PAGE_W-1:0]};
      st4_base_hi <= s4_base[PAGE_W-1:LO_PAGE_W];
      st4_offset_hi <= st3_offset[PAGE_W-1:LO_PAGE_W];
      st4_sum_up <= s4_base[PAGE_W-1-:HI_UP_W] + st3_offset[PAGE_W-1-:HI_UP_W];
      st4_sum_up_inc <= s4_base[PAGE_W-1-:HI_UP_W] + st3_offset[PAGE_W-1-:HI_UP_W] + 1'b1;
      st4_tracked <= st3_tracked;
      st4_guest <= st3_guest;
      st4_pasid_en <= st3_pasid_en;
      st4_pasid_hit <= st3_pasid_hit;
      st4_pasid_new <= st3_pasid_new;
      st4_rid_en <= st3_rid_en;
      st4_rid_hit <= st3_rid_hit;
      st4_rid_new <= st3_rid_new;
    end

    // S5: high half of the add, header rewrite, routing. Each lane has its own LANES=1 port
    // bundles, joined to the lane element of the unit's ports below.
    nk_qwr_if lane_fp ();
    nk_npwr_if lane_np ();
    nk_reg_if lane_regs ();
    nk_lreq_if lane_lreq ();
    logic out_mwr;
    logic [MAX_GUESTS-1:0] out_parity;

    nk_xlat_route #(
        .SIDE(SIDE),
        .TRACK_EN(TRACK_EN)
    ) u_route (
        .clk(clk),
        .rst_n(rst_n),
        .valid(st4_valid),
        .sop(st4.sop),
        .eop(st4.eop),
        .data(st4.data),
        .dw_count(st4.dw_count),
        .bad(st4.bad),
        .hdr(st4.hdr),
        .payload_dw(st4.payload_dw),
        .reg_hit(st4.reg_hit),
        .hdr_err(st4.hdr_err),
        .hdr_err_type(st4.hdr_err_type),
        .parity(st4.parity),
        .track_en(st4.track_en),
        .guest(st4_guest),
        .pfx_valid(st4.pfx_valid),
        .pfx(st4.pfx),
        .mwr(st4.mwr),
        .miss(st4_miss),
        .win(st4_win),
        .sum_lo(st4_sum_lo),
        .carry(st4_carry),
        .base_hi(st4_base_hi),
        .offset_hi(st4_offset_hi),
        .sum_up(st4_sum_up),
        .sum_up_inc(st4_sum_up_inc),
        .tracked(st4_tracked),
        .rid_en(st4_rid_en),
        .rid_hit(st4_rid_hit),
        .rid_new(st4_rid_new),
        .pasid_en(st4_pasid_en),
        .pasid_hit(st4_pasid_hit),
        .pasid_new(st4_pasid_new),
        .bridge_id(cfg_peer.bdf),
        .peer_bme(cfg_peer.bus_master_en),
        .peer_contained(peer_contained),
        .prev_fwd(prev_fwd),
        .prev_trk(prev_trk),
        .prev_key(prev_key),
        .prev_page(prev_page),
        .prev_parity(prev_route_parity),
        .prev_guest(prev_guest),
        .fwd_now(fwd_now),
        .trk_now(trk_now),
        .key_now(key_now),
        .page_now(page_now),
        .parity_now(parity_now),
        .guest_now(guest_now),
        .fp(lane_fp),
        .np(lane_np),
        .regs(lane_regs),
        .lreq(lane_lreq),
        .desc_valid(desc.valid[lane]),
        .desc_guest(desc.guest[lane]),
        .desc_key(desc.key[lane]),
        .desc_page(desc.page[lane]),
        .desc_parity(desc.parity[lane]),
        .pend_inc(desc.pend_inc[lane]),
        .pend_inc_guest(desc.pend_inc_guest[lane]),
        .pend_inc_parity(desc.pend_inc_parity[lane]),
        .pend_drop(desc.pend_drop[lane]),
        .pend_drop_guest(desc.pend_drop_guest[lane]),
        .pend_drop_parity(desc.pend_drop_parity[lane]),
        .out_mwr(out_mwr),
        .out_parity(out_parity),
        .rel_p_hdr(rel_p_hdr[lane]),
        .rel_np_hdr(rel_np_hdr[lane]),
        .rel_p_data(rel_p_data[lane]),
        .rel_np_data(rel_np_data[lane]),
        .tlp_data_cr(rel_data_cr[lane]),
        .err(err[lane]),
        .cnt(cnt[lane])
    );

    assign lane_fp.ready = fp.ready;
    assign fp.valid[lane] = lane_fp.valid[0];
    assign fp.sop[lane] = lane_fp.sop[0];
    assign fp.eop[lane] = lane_fp.eop[0];
    assign fp.data[lane] = lane_fp.data[0];
    assign fp.dw_count[lane] = lane_fp.dw_count[0];
    assign fp.payload_dw[lane] = lane_fp.payload_dw[0];
    assign fp.pfx[lane] = lane_fp.pfx[0];
    assign fp.bad[lane] = lane_fp.bad[0];
    assign fp.tracked[lane] = lane_fp.tracked[0];

    assign np.valid[lane] = lane_np.valid[0];
    assign np.hdr[lane] = lane_np.hdr[0];
    assign np.orig_req_id[lane] = lane_np.orig_req_id[0];
    assign np.orig_tag[lane] = lane_np.orig_tag[0];
    assign np.pfx[lane] = lane_np.pfx[0];

    assign lane_regs.rdata[0] = regs.rdata[lane];
    assign regs.valid[lane] = lane_regs.valid[0];
    assign regs.write[lane] = lane_regs.write[0];
    assign regs.addr[lane] = lane_regs.addr[0];
    assign regs.strb[lane] = lane_regs.strb[0];
    assign regs.wdata[lane] = lane_regs.wdata[0];

    assign lreq.valid[lane] = lane_lreq.valid[0];
    assign lreq.status[lane] = lane_lreq.status[0];
    assign lreq.reg_read[lane] = lane_lreq.reg_read[0];
    assign lreq.hdr[lane] = lane_lreq.hdr[0];

    // posted writes in each stage, with their parity snapshots
    assign stage_mwr[lane] = {
      out_mwr,
      st4_valid && st4.mwr,
      st3_valid && st3.mwr,
      st2_valid && st2.mwr,
      st1_valid && st1.mwr,
      in_valid && in_beat.mwr
    };
    assign stage_parity[lane] = {
      out_parity, st4.parity, st3.parity, st2.parity, st1.parity, in_beat.parity
    };
  end

  // Credits released at the route, both halves in one count. Data releases above the
  // per-cycle field width carry over. The owed count plus the data of every subset of the
  // lanes is added ahead, and the route's late release flags pick one sum.
  localparam int unsigned SUBSETS = 1 << LANES;

  logic [1:0] sum_p_hdr;
  logic [1:0] sum_np_hdr;
  logic [OWED_W-1:0] owed_p;
  logic [OWED_W-1:0] owed_np;
  logic [SUBSETS-1:0][OWED_W-1:0] owed_p_sum;
  logic [SUBSETS-1:0][OWED_W-1:0] owed_np_sum;
  logic [SUBSETS-1:0][6:0] give_p_by;
  logic [SUBSETS-1:0][6:0] give_np_by;
  logic [SUBSETS-1:0][OWED_W-1:0] owed_p_by;
  logic [SUBSETS-1:0][OWED_W-1:0] owed_np_by;
  logic [6:0] give_p;
  logic [6:0] give_np;
  logic [OWED_W-1:0] owed_p_rest;
  logic [OWED_W-1:0] owed_np_rest;

  // what stays owed is formed beside the compare, not after it
  always_comb begin
    for (int subset = 0; subset < SUBSETS; subset++) begin
      logic p_over;
      logic np_over;
      owed_p_sum[subset]  = owed_p;
      owed_np_sum[subset] = owed_np;
      for (int lane = 0; lane < LANES; lane++) begin
        if (subset[lane]) begin
          owed_p_sum[subset] += OWED_W'(rel_data_cr[lane]);
          owed_np_sum[subset] += OWED_W'(rel_data_cr[lane]);
        end
      end
      p_over = owed_p_sum[subset] > OWED_W'(REL_DATA_MAX);
      np_over = owed_np_sum[subset] > OWED_W'(REL_DATA_MAX);
      give_p_by[subset] = p_over ? 7'(REL_DATA_MAX) : 7'(owed_p_sum[subset]);
      give_np_by[subset] = np_over ? 7'(REL_DATA_MAX) : 7'(owed_np_sum[subset]);
      owed_p_by[subset] = p_over ? owed_p_sum[subset] - OWED_W'(REL_DATA_MAX) : '0;
      owed_np_by[subset] = np_over ? owed_np_sum[subset] - OWED_W'(REL_DATA_MAX) : '0;
    end
  end

  always_comb begin
    sum_p_hdr  = '0;
    sum_np_hdr = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      sum_p_hdr += rel_p_hdr[lane];
      sum_np_hdr += rel_np_hdr[lane];
    end
  end

  assign give_p = give_p_by[rel_p_data];
  assign give_np = give_np_by[rel_np_data];
  assign owed_p_rest = owed_p_by[rel_p_data];
  assign owed_np_rest = owed_np_by[rel_np_data];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_p  <= '0;
      owed_np <= '0;
      cr_rel  <= CR_REL_NONE;
    end else begin
      owed_p <= owed_p_rest;
      owed_np <= owed_np_rest;
      cr_rel <= '{
          p_hdr: sum_p_hdr,
          p_data: give_p,
          np_hdr: sum_np_hdr,
          np_data: give_np,
          cpl_hdr: 2'd0,
          cpl_data: 7'd0
      };
    end
  end

  // posted writes of each guest's parity between the input and the FP write
  logic [MAX_GUESTS-1:0][1:0] busy;

  always_comb begin
    busy = '0;
    if (TRACK_EN) begin
      for (int g = 0; g < MAX_GUESTS; g++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          for (int k = 0; k < BUSY_STAGES; k++) begin
            if (stage_mwr[lane][k]) busy[g][stage_parity[lane][k][g]] = 1'b1;
          end
        end
      end
    end
  end

  assign desc.pipe_busy = busy;

endmodule

// verilog_format: off
`pragma diagnostic pop
// verilog_format: on

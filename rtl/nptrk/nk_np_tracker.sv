// Non-posted tracker of one direction. Requests leaving the NP queue take a free tag, and
// completions coming back are matched by tag, up to one per beat half, checked against the
// request and forwarded to FC with the original requester ID and tag, five cycles after
// ingress. Tags that outlive the programmed timeout are retired with a timeout request to
// the requester's side and quarantined for one more period before they are reused. While the
// completer's side is contained every live tag is retired as if it had timed out, and while
// the requester's side is contained every live tag is quarantined without an answer.
module nk_np_tracker
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter side_e REQ_SIDE = SIDE_H,
    parameter int unsigned TAGS = nk_pkg::NUM_TAGS,
    parameter int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,
    nk_ing_if.dst cpl_ing,
    nk_qwr_if.src fc,
    nk_tag_if.tracker tag,
    nk_tmo_if.src tmo,
    nk_csr_if.slave csr,
    /* verilator lint_off UNUSEDSIGNAL */
    // only the bus/device/function is used
    input cfg_side_t cfg_req,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NUM_SIDES-1:0] contained,
    output cr_rel_t cr_rel,
    output err_event_t [LANES-1:0] err,
    output err_event_t tmo_err,
    output logic flush_busy
);

  localparam side_e CPL_SIDE = side_e'(~REQ_SIDE);
  localparam logic [REG_ADDR_W-1:0] BLOCK_BASE = (REQ_SIDE == SIDE_C) ? RB_NPT_H : RB_NPT_C;
  localparam logic [CSR_QW_ADDR_W-1:0] BLOCK_QW = BLOCK_BASE[REG_ADDR_W-1:3];

  // registers
  logic [PRESCALE_W-1:0] tmo_prescale;
  logic [AGE_W-1:0] tmo_limit;
  logic [PRESCALE_W-1:0] tmo_prescale_next;
  logic [AGE_W-1:0] tmo_limit_next;
  logic prescale_write;
  logic [COUNTER_W-1:0] late_count;
  logic [COUNTER_W-1:0] unexp_count;
  logic [COUNTER_W-1:0] tmo_count;
  logic [IDX_W:0] live_count;

  // allocation
  logic alloc_valid;
  logic [IDX_W-1:0] alloc_tag;
  npt_entry_t alloc_entry;
  logic [IDX_W-1:0] tag_offer;

  // match stage, one lane per beat half
  logic [LANES-1:0] match_rd_en;
  logic [LANES-1:0][IDX_W-1:0] match_rd_tag;
  match_word_t [LANES-1:0] match_rd_word;
  progress_t [LANES-1:0] match_rd_progress;
  logic [LANES-1:0][IDX_W-1:0] match_progress_tag;
  logic [LANES-1:0] match_progress_flag;
  logic [TAGS-1:0] progressed;
  logic [LANES-1:0][IDX_W-1:0] head_tag;
  logic [LANES-1:0][IDX_W-1:0] state_tag;
  logic [LANES-1:0] state_live;
  logic [LANES-1:0] state_quar;
  logic [LANES-1:0] busy_set;
  logic [LANES-1:0] busy_clear;
  logic [LANES-1:0] release_valid;
  logic [LANES-1:0] commit_valid;
  progress_t [LANES-1:0] commit_progress;
  logic [LANES-1:0] event_valid;
  err_type_e [LANES-1:0] event_type;
  logic [LANES-1:0][HDR_W-1:0] event_hdr;
  logic [LANES-1:0] drop_valid;
  logic [LANES-1:0][10:0] drop_payload_dw;
  logic [LANES-1:0] late_inc;
  logic [LANES-1:0] unexp_inc;

  // timeout
  logic expire_room;
  logic expire_valid;
  logic [IDX_W-1:0] expire_tag;
  logic unquar_valid;
  logic [IDX_W-1:0] unquar_tag;

  nk_npt_alloc #(
      .TAGS (TAGS),
      .LANES(LANES)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .tag_avail(tag.avail),
      .tag_offer(tag_offer),
      .tag_take(tag.take),
      .tag_hdr(tag.hdr),
      .tag_orig_req_id(tag.orig_req_id),
      .tag_orig_tag(tag.orig_tag),
      .release_valid(release_valid),
      .release_tag(state_tag),
      .unquar_valid(unquar_valid),
      .unquar_tag(unquar_tag),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_entry(alloc_entry)
  );

  assign tag.tag = TAG_W'(tag_offer);

  // header fields by lane
  tlp_kind_e [LANES-1:0] in_kind;
  logic [LANES-1:0][PCIE_TAG_W-1:0] in_tag;
  logic [LANES-1:0][15:0] in_req_id;
  logic [LANES-1:0][2:0] in_status;
  logic [LANES-1:0] in_has_data;
  logic [LANES-1:0][11:0] in_byte_count;
  logic [LANES-1:0][LA_W-1:0] in_lower_addr;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      in_kind[lane] = cpl_ing.hdr[lane].kind;
      in_tag[lane] = cpl_ing.hdr[lane].tag;
      in_req_id[lane] = cpl_ing.hdr[lane].req_id;
      in_status[lane] = cpl_ing.hdr[lane].cpl_status;
      in_has_data[lane] = cpl_ing.hdr[lane].has_data;
      in_byte_count[lane] = cpl_ing.hdr[lane].byte_count;
      in_lower_addr[lane] = cpl_ing.hdr[lane].lower_addr;
    end
  end

  nk_npt_match #(
      .TAGS (TAGS),
      .LANES(LANES)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_ing.valid),
      .in_sop(cpl_ing.sop),
      .in_eop(cpl_ing.eop),
      .in_data(cpl_ing.data),
      .in_dw_count(cpl_ing.dw_count),
      .in_bad(cpl_ing.bad),
      .in_kind(in_kind),
      .in_tag(in_tag),
      .in_req_id(in_req_id),
      .in_status(in_status),
      .in_has_data(in_has_data),
      .in_byte_count(in_byte_count),
      .in_lower_addr(in_lower_addr),
      .in_payload_dw(cpl_ing.payload_dw),
      .in_hdr_err(cpl_ing.hdr_err),
      .in_hdr_err_type(cpl_ing.hdr_err_type),
      .cpl_id(cfg_req.bdf),
      .rd_en(match_rd_en),
      .rd_tag(match_rd_tag),
      .rd_word(match_rd_word),
      .rd_progress(match_rd_progress),
      .progress_tag(match_progress_tag),
      .progress_flag(match_progress_flag),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .alloc_entry(alloc_entry),
      .head_tag(head_tag),
      .state_tag(state_tag),
      .state_live(state_live),
      .state_quar(state_quar),
      .busy_set(busy_set),
      .busy_clear(busy_clear),
      .release_valid(release_valid),
      .expire_valid(expire_valid),
      .expire_tag(expire_tag),
      .commit_valid(commit_valid),
      .commit_progress(commit_progress),
      .out_valid(fc.valid),
      .out_sop(fc.sop),
      .out_eop(fc.eop),
      .out_data(fc.data),
      .out_dw_count(fc.dw_count),
      .out_payload_dw(fc.payload_dw),
      .out_bad(fc.bad),
      .event_valid(event_valid),
      .event_type(event_type),
      .event_hdr(event_hdr),
      .drop_valid(drop_valid),
      .drop_payload_dw(drop_payload_dw),
      .late_inc(late_inc),
      .unexp_inc(unexp_inc)
  );

  assign fc.tracked = '0;

  nk_npt_timeout #(
      .TAGS (TAGS),
      .LANES(LANES)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .prescale(tmo_prescale),
      .prescale_write(prescale_write),
      .limit(tmo_limit),
      .limit_next(tmo_limit_next),
      .force_expire(contained != '0),
      .quiet(contained[REQ_SIDE]),
      .live_set(alloc_valid),
      .live_set_tag(alloc_tag),
      .head_tag(head_tag),
      .match_tag(state_tag),
      .match_live(state_live),
      .match_quar(state_quar),
      .busy_set(busy_set),
      .busy_clear(busy_clear),
      .release_tag(release_valid),
      .expire_room(expire_room),
      .expire_valid(expire_valid),
      .expire_tag(expire_tag),
      .unquar_valid(unquar_valid),
      .unquar_tag(unquar_tag),
      .live_count(live_count)
  );

  // Entry RAMs, one copy per reader, written when a tag goes live, and progress, written by
  // completion updates, so that the two never meet on a write port. A tag's flag says whether
  // its progress is newer than its entry. Each lane has its own match copy, and expiries read
  // the retire copy.
  retire_word_t retire_rd_word;
  progress_t retire_rd_progress;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      match_progress_flag[lane] = progressed[match_progress_tag[lane]];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      progressed <= '0;
    end else begin
      if (alloc_valid) progressed[alloc_tag] <= 1'b0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (commit_valid[lane]) progressed[state_tag[lane]] <= 1'b1;
      end
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    nk_ram_1r1w #(
        .WIDTH(MATCH_W),
        .DEPTH(TAGS)
    ) u_match_ram (
        .clk(clk),
        .wr_en(alloc_valid),
        .wr_addr(alloc_tag),
        .wr_data(to_match_word(alloc_entry)),
        .rd_en(match_rd_en[lane]),
        .rd_addr(match_rd_tag[lane]),
        .rd_data(match_rd_word[lane])
    );
  end

  nk_ram_1r1w #(
      .WIDTH(RETIRE_W),
      .DEPTH(TAGS)
  ) u_retire_ram (
      .clk(clk),
      .wr_en(alloc_valid),
      .wr_addr(alloc_tag),
      .wr_data(to_retire_word(alloc_entry)),
      .rd_en(expire_valid),
      .rd_addr(expire_tag),
      .rd_data(retire_rd_word)
  );

  // With one lane the progress is one 1R1W RAM per reader. With two, both lanes update it and
  // three readers take it in one cycle, so it is held in flops, 5,120 bits. Banks of 1R1W
  // RAMs with a live-value table would need six banks of that size. The flops read the old
  // value in a write cycle, which the match pipeline forwards around as it does for the RAMs.
  // The byte counts and lower addresses are kept apart, because synthesis takes no flop
  // array over 4,096 bits.
  if (LANES == 1) begin : g_progress_ram
    nk_ram_1r1w #(
        .WIDTH(PROGRESS_W),
        .DEPTH(TAGS)
    ) u_match_progress_ram (
        .clk(clk),
        .wr_en(commit_valid),
        .wr_addr(state_tag),
        .wr_data(commit_progress),
        .rd_en(match_rd_en),
        .rd_addr(match_rd_tag),
        .rd_data(match_rd_progress)
    );

    nk_ram_1r1w #(
        .WIDTH(PROGRESS_W),
        .DEPTH(TAGS)
    ) u_retire_progress_ram (
        .clk(clk),
        .wr_en(commit_valid),
        .wr_addr(state_tag),
        .wr_data(commit_progress),
        .rd_en(expire_valid),
        .rd_addr(expire_tag),
        .rd_data(retire_rd_progress)
    );
  end else begin : g_progress_flops
    logic [BC_W-1:0] byte_counts[TAGS];
    logic [LA_W-1:0] lower_addrs[TAGS];

    // the high half's commit is the newer one of a tag
    always_ff @(posedge clk) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (commit_valid[lane]) begin
          byte_counts[state_tag[lane]] <= commit_progress[lane].byte_count;
          lower_addrs[state_tag[lane]] <= commit_progress[lane].lower_addr;
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (match_rd_en[lane]) begin
          match_rd_progress[lane] <= '{
              byte_count: byte_counts[match_rd_tag[lane]],
              lower_addr: lower_addrs[match_rd_tag[lane]]
          };
        end
      end
      if (expire_valid) begin
        retire_rd_progress <= '{
            byte_count: byte_counts[expire_tag],
            lower_addr: lower_addrs[expire_tag]
        };
      end
    end
  end

  // Retire read, one cycle after the expiry. Neither RAM is written at an expiring tag in the
  // expiry cycle, because the tag is live and a completion that meets its expiry is late.
  logic retire_valid;
  logic retire_progressed;
  retire_word_t retire_word;

  // A quiet expiry quarantines its tag and sends nothing, because its requester is contained.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_valid <= 1'b0;
    end else begin
      retire_valid <= expire_valid && !contained[REQ_SIDE];
    end
  end

  always_ff @(posedge clk) begin
    retire_progressed <= progressed[expire_tag];
  end

  always_comb begin
    retire_word = retire_rd_word;
    if (retire_progressed) begin
      retire_word.byte_count = retire_rd_progress.byte_count;
      retire_word.lower_addr = retire_rd_progress.lower_addr;
    end
  end

  // tags left to retire for a containment, counting takes on their way to live
  logic take_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      flush_busy <= 1'b0;
    end else begin
      take_q <= tag.take;
      flush_busy <= contained != '0 && (live_count != '0 || tag.take || take_q || alloc_valid);
    end
  end

  // timeout requests
  typedef struct packed {
    logic [15:0] req_id;
    logic [PCIE_TAG_W-1:0] tag;
    logic [2:0] tc;
    logic [2:0] attr;
    logic [BC_W-1:0] byte_count;
    logic [LA_W-1:0] lower_addr;
  } tmo_req_t;

  localparam int unsigned TMO_CNT_W = $clog2(TMO_DEPTH + 1);

  tmo_req_t tmo_push_req;
  tmo_req_t tmo_head;
  logic tmo_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  // read by the bound checker
  logic tmo_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TMO_CNT_W-1:0] tmo_fill;
  logic tmo_room;

  assign tmo_push_req = '{
          req_id: retire_word.orig_rid,
          tag: retire_word.orig_tag,
          tc: retire_word.tc,
          attr: retire_word.attr,
          byte_count: retire_word.byte_count,
          lower_addr: retire_word.lower_addr
      };

  nk_fifo #(
      .WIDTH($bits(tmo_req_t)),
      .DEPTH(TMO_DEPTH)
  ) u_tmo_fifo (
      .clk(clk),
      .rst_n(rst_n),
      .push(retire_valid),
      .push_data(tmo_push_req),
      .pop(tmo.valid && tmo.ready),
      .head(tmo_head),
      .empty(tmo_empty),
      .full(tmo_full),
      .count(tmo_fill)
  );

  assign tmo.valid = !tmo_empty;
  assign tmo.req_id = tmo_head.req_id;
  assign tmo.tag = tmo_head.tag;
  assign tmo.tc = tmo_head.tc;
  assign tmo.attr = tmo_head.attr;
  assign tmo.byte_count = tmo_head.byte_count;
  assign tmo.lower_addr = tmo_head.lower_addr;

  assign tmo_room = 32'(tmo_fill) + 32'(retire_valid) < TMO_DEPTH;

  // Match stage events and timeout events leave on outputs of their own, each two cycles
  // after the match stage or the expiry, so neither waits for the other and error reporting
  // never holds an expiry back. Each lane has its own match stage event.
  err_event_t [LANES-1:0] match_event_q;
  err_event_t timeout_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_event_q <= '0;
      err <= '0;
    end else begin
      for (int lane = 0; lane < LANES; lane++) begin
        match_event_q[lane] <= '{
            valid: event_valid[lane],
            etype: event_type[lane],
            side: CPL_SIDE,
            hdr: event_hdr[lane],
            pfx_valid: 1'b0,
            pfx: '0
        };
      end
      err <= match_event_q;
    end
  end

  always_comb begin
    logic [31:0] dword0;
    logic [31:0] dword1;
    logic [31:0] dword2;

    dword0 = {FT_CPL, 24'h0};
    dword0[23] = retire_word.orig_tag[9];
    dword0[22:20] = retire_word.tc;
    dword0[19] = retire_word.orig_tag[8];
    dword0[18] = retire_word.attr[2];
    dword0[13:12] = retire_word.attr[1:0];
    dword1 = {cfg_req.bdf, CPL_CA, 1'b0, retire_word.byte_count[11:0]};
    dword2 = {retire_word.orig_rid, retire_word.orig_tag[7:0], 1'b0, retire_word.lower_addr};
    timeout_event = '{
        valid: retire_valid,
        etype: ERR_CPL_TIMEOUT,
        side: REQ_SIDE,
        hdr: {32'h0, dword2, dword1, dword0},
        pfx_valid: 1'b0,
        pfx: '0
    };
  end

  assign expire_room = tmo_room;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tmo_err <= '0;
    end else begin
      tmo_err <= timeout_event;
    end
  end

  // credits of dropped completions, up to one per lane a cycle
  localparam int unsigned DROP_SETS = 2 ** LANES;

  logic [8:0] cr_data_backlog;
  logic [8:0] cr_data_left;
  logic [DROP_SETS-1:0][8:0] cr_data_added;
  logic [6:0] cr_data_out;
  logic [1:0] cr_hdr_out;

  assign cr_data_out = (cr_data_backlog > 9'(CR_REL_DATA_MAX)) ? 7'(CR_REL_DATA_MAX) :
      cr_data_backlog[6:0];

  // Every sum is formed from registers, one for each set of dropping lanes, and the match
  // stage decisions only select one.
  assign cr_data_left = cr_data_backlog - 9'(cr_data_out);

  always_comb begin
    for (int set = 0; set < DROP_SETS; set++) begin
      cr_data_added[set] = cr_data_left;
      for (int lane = 0; lane < LANES; lane++) begin
        if (set[lane]) begin
          cr_data_added[set] = cr_data_added[set] + 9'(data_credits(drop_payload_dw[lane]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cr_data_backlog <= '0;
      cr_hdr_out <= '0;
    end else begin
      cr_hdr_out <= 2'($countones(drop_valid));
      cr_data_backlog <= cr_data_added[drop_valid];
    end
  end

  always_comb begin
    cr_rel = CR_REL_NONE;
    cr_rel.cpl_hdr = cr_hdr_out;
    cr_rel.cpl_data = cr_data_out;
  end

  // one channel per side and lane, host low first
  localparam int unsigned CHANNELS = NUM_SIDES * LANES;

  logic [CHANNELS-1:0][PRESCALE_W-1:0] prescale_seen;
  logic [CHANNELS-1:0][AGE_W-1:0] limit_seen;
  logic [CHANNELS-1:0][COUNTER_W-1:0] late_seen;
  logic [CHANNELS-1:0][COUNTER_W-1:0] unexp_seen;
  logic [CHANNELS-1:0][COUNTER_W-1:0] tmo_seen;

  // register file, as a read on one channel sees it
  function automatic logic [31:0] reg_value(input int unsigned index, input int unsigned channel);
    case (index)
      REG_TMO_PRESCALE: return 32'(prescale_seen[channel]);
      REG_TMO_LIMIT: return 32'(limit_seen[channel]);
      REG_LIVE: return 32'(live_count);
      REG_LATE_CNT: return late_seen[channel];
      REG_UNEXP_CNT: return unexp_seen[channel];
      REG_TMO_CNT: return tmo_seen[channel];
      default: return 32'h0;
    endcase
  endfunction

  // Counts up by one per lane, saturating.
  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic clear, input logic [1:0] inc);
    logic [COUNTER_W-1:0] counted;
    // the clear selects last, so the register decode stays off the incrementer
    counted = (value > COUNTER_W'('1) - COUNTER_W'(inc)) ? COUNTER_W'('1) : value + COUNTER_W'(inc);
    return clear ? COUNTER_W'(inc) : counted;
  endfunction

  logic [CHANNELS-1:0] csr_hit;
  logic [CHANNELS-1:0][REG_QWORDS*2-1:0] dword_write;
  logic [CHANNELS-1:0][1:0] csr_offset_hi;
  logic [REG_QWORDS*2-1:0] clear_any;

  always_comb begin
    clear_any = '0;
    for (int s = 0; s < CHANNELS; s++) begin
      csr_hit[s] = csr.req[s] && csr.addr[s] >= BLOCK_QW &&
          csr.addr[s] < BLOCK_QW + CSR_QW_ADDR_W'(REG_QWORDS);
      csr_offset_hi[s] = 2'(csr.addr[s] - BLOCK_QW);
      for (int d = 0; d < REG_QWORDS * 2; d++) begin
        dword_write[s][d] = csr_hit[s] && csr.write[s] && 32'(csr_offset_hi[s]) == d / 2 &&
            csr.strb[s][(d%2)*4+:4] != '0;
      end
      clear_any = clear_any | dword_write[s];
    end
  end

  assign prescale_write = clear_any[REG_TMO_PRESCALE];

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // a prescale as one channel's write leaves it
  function automatic logic [PRESCALE_W-1:0] prescale_written(
      input logic [PRESCALE_W-1:0] value, input logic write, input logic [2:0] strb,
      input logic [PRESCALE_W-1:0] wdata);
    logic [PRESCALE_W-1:0] result;
    result = value;
    if (write) begin
      result = (value & ~PRESCALE_W'(byte_mask({1'b0, strb}))) |
          (wdata & PRESCALE_W'(byte_mask({1'b0, strb})));
    end
    return result;
  endfunction

  // channels in order, host first
  always_comb begin
    tmo_prescale_next = tmo_prescale;
    tmo_limit_next = tmo_limit;
    for (int s = 0; s < CHANNELS; s++) begin
      tmo_prescale_next = prescale_written(tmo_prescale_next, dword_write[s][REG_TMO_PRESCALE],
                                           csr.strb[s][2:0], csr.wdata[s][PRESCALE_W-1:0]);
      if (dword_write[s][REG_TMO_LIMIT] && csr.strb[s][4]) tmo_limit_next = csr.wdata[s][39:32];
    end
  end

  // A read in the x16 build sees the writes of the lower channels in its cycle, and in the
  // default build the values from before them.
  if (LANES > 1) begin : g_seen_lower
    always_comb begin
      logic [PRESCALE_W-1:0] prescale;
      logic [AGE_W-1:0] limit;
      logic [REG_QWORDS*2-1:0] written;

      prescale = tmo_prescale;
      limit = tmo_limit;
      written = '0;
      for (int s = 0; s < CHANNELS; s++) begin
        prescale_seen[s] = prescale;
        limit_seen[s] = limit;
        late_seen[s] = written[REG_LATE_CNT] ? '0 : late_count;
        unexp_seen[s] = written[REG_UNEXP_CNT] ? '0 : unexp_count;
        tmo_seen[s] = written[REG_TMO_CNT] ? '0 : tmo_count;
        prescale = prescale_written(prescale, dword_write[s][REG_TMO_PRESCALE], csr.strb[s][2:0],
                                    csr.wdata[s][PRESCALE_W-1:0]);
        if (dword_write[s][REG_TMO_LIMIT] && csr.strb[s][4]) limit = csr.wdata[s][39:32];
        written = written | dword_write[s];
      end
    end
  end else begin : g_seen_before
    always_comb begin
      for (int s = 0; s < CHANNELS; s++) begin
        prescale_seen[s] = tmo_prescale;
        limit_seen[s] = tmo_limit;
        late_seen[s] = late_count;
        unexp_seen[s] = unexp_count;
        tmo_seen[s] = tmo_count;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tmo_prescale <= TMO_PRESCALE_RESET;
      tmo_limit <= TMO_LIMIT_RESET;
    end else begin
      tmo_prescale <= tmo_prescale_next;
      tmo_limit <= tmo_limit_next;
    end
  end

  // Counting waits a cycle, to keep the match stage decision off the counters.
  logic [1:0] late_inc_q;
  logic [1:0] unexp_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_inc_q  <= '0;
      unexp_inc_q <= '0;
    end else begin
      late_inc_q  <= 2'($countones(late_inc));
      unexp_inc_q <= 2'($countones(unexp_inc));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_count  <= '0;
      unexp_count <= '0;
      tmo_count   <= '0;
    end else begin
      late_count  <= count_up(late_count, clear_any[REG_LATE_CNT], late_inc_q);
      unexp_count <= count_up(unexp_count, clear_any[REG_UNEXP_CNT], unexp_inc_q);
      tmo_count   <= count_up(tmo_count, clear_any[REG_TMO_CNT], 2'(retire_valid));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
    end else begin
      for (int s = 0; s < CHANNELS; s++) begin
        csr.rdata[s] <= '0;
        if (csr_hit[s] && !csr.write[s]) begin
          csr.rdata[s] <= {
            reg_value(32'(csr_offset_hi[s]) * 2 + 1, s), reg_value(32'(csr_offset_hi[s]) * 2, s)
          };
        end
      end
    end
  end

endmodule

// Non-posted tracker of one direction. Requests leaving the NP queue take a free tag, and
// completions coming back are matched by tag, checked against the request and forwarded to
// FC with the original requester ID and tag, five cycles after ingress. Tags that outlive
// the programmed timeout are retired with a timeout request to the requester's side and
// quarantined for one more period before they are reused. While the completer's side is
// contained every live tag is retired as if it had timed out, and while the requester's side
// is contained every live tag is quarantined without an answer.
module nk_np_tracker
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter side_e REQ_SIDE = SIDE_H,
    parameter int unsigned TAGS = nk_pkg::NUM_TAGS,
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
    output err_event_t err,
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

  // match stage
  logic match_rd_en;
  logic [IDX_W-1:0] match_rd_tag;
  match_word_t match_rd_word;
  progress_t match_rd_progress;
  logic [IDX_W-1:0] match_progress_tag;
  logic match_progress_flag;
  logic [TAGS-1:0] progressed;
  logic [IDX_W-1:0] head_tag;
  logic [IDX_W-1:0] state_tag;
  logic state_live;
  logic state_quar;
  logic busy_set;
  logic busy_clear;
  logic release_valid;
  logic commit_valid;
  progress_t commit_progress;
  logic event_valid;
  err_type_e event_type;
  logic [HDR_W-1:0] event_hdr;
  logic drop_valid;
  logic [10:0] drop_payload_dw;
  logic late_inc;
  logic unexp_inc;

  // timeout
  logic expire_room;
  logic expire_valid;
  logic [IDX_W-1:0] expire_tag;
  logic unquar_valid;
  logic [IDX_W-1:0] unquar_tag;

  nk_npt_alloc #(
      .TAGS(TAGS)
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

  nk_npt_match #(
      .TAGS(TAGS)
  ) u_match (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(cpl_ing.valid[0]),
      .in_sop(cpl_ing.sop[0]),
      .in_eop(cpl_ing.eop[0]),
      .in_data(cpl_ing.data[0]),
      .in_dw_count(cpl_ing.dw_count[0]),
      .in_bad(cpl_ing.bad[0]),
      .in_kind(cpl_ing.hdr[0].kind),
      .in_tag(cpl_ing.hdr[0].tag),
      .in_req_id(cpl_ing.hdr[0].req_id),
      .in_status(cpl_ing.hdr[0].cpl_status),
      .in_has_data(cpl_ing.hdr[0].has_data),
      .in_byte_count(cpl_ing.hdr[0].byte_count),
      .in_lower_addr(cpl_ing.hdr[0].lower_addr),
      .in_payload_dw(cpl_ing.payload_dw[0]),
      .in_hdr_err(cpl_ing.hdr_err[0]),
      .in_hdr_err_type(cpl_ing.hdr_err_type[0]),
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
      .out_valid(fc.valid[0]),
      .out_sop(fc.sop[0]),
      .out_eop(fc.eop[0]),
      .out_data(fc.data[0]),
      .out_dw_count(fc.dw_count[0]),
      .out_payload_dw(fc.payload_dw[0]),
      .out_bad(fc.bad[0]),
      .event_valid(event_valid),
      .event_type(event_type),
      .event_hdr(event_hdr),
      .drop_valid(drop_valid),
      .drop_payload_dw(drop_payload_dw),
      .late_inc(late_inc),
      .unexp_inc(unexp_inc)
  );

  assign fc.tracked[0] = 1'b0;

  nk_npt_timeout #(
      .TAGS(TAGS)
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

  // Entry RAMs, one copy per reader, written when a tag goes live, and progress RAMs, written
  // by completion updates, so that the two never meet on a write port. A tag's flag says
  // whether its progress RAM words are newer than its entry.
  retire_word_t retire_rd_word;
  progress_t retire_rd_progress;

  assign match_progress_flag = progressed[match_progress_tag];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      progressed <= '0;
    end else begin
      if (alloc_valid) progressed[alloc_tag] <= 1'b0;
      if (commit_valid) progressed[state_tag] <= 1'b1;
    end
  end

  nk_ram_1r1w #(
      .WIDTH(MATCH_W),
      .DEPTH(TAGS)
  ) u_match_ram (
      .clk(clk),
      .wr_en(alloc_valid),
      .wr_addr(alloc_tag),
      .wr_data(to_match_word(alloc_entry)),
      .rd_en(match_rd_en),
      .rd_addr(match_rd_tag),
      .rd_data(match_rd_word)
  );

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
  // never holds an expiry back.
  err_event_t match_event_q;
  err_event_t timeout_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_event_q <= '0;
      err <= '0;
    end else begin
      match_event_q <= '{
          valid: event_valid,
          etype: event_type,
          side: CPL_SIDE,
          hdr: event_hdr,
          pfx_valid: 1'b0,
          pfx: '0
      };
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

  // credits of dropped completions
  logic [8:0] cr_data_backlog;
  logic [8:0] cr_data_left;
  logic [8:0] cr_data_added;
  logic [6:0] cr_data_out;
  logic cr_hdr_out;

  assign cr_data_out = (cr_data_backlog > 9'(CR_REL_DATA_MAX)) ? 7'(CR_REL_DATA_MAX) :
      cr_data_backlog[6:0];

  // Both sums are formed from registers, and the match stage decision only selects one.
  assign cr_data_left = cr_data_backlog - 9'(cr_data_out);
  assign cr_data_added = cr_data_left + 9'(data_credits(drop_payload_dw));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cr_data_backlog <= '0;
      cr_hdr_out <= 1'b0;
    end else begin
      cr_hdr_out <= drop_valid;
      cr_data_backlog <= drop_valid ? cr_data_added : cr_data_left;
    end
  end

  always_comb begin
    cr_rel = CR_REL_NONE;
    cr_rel.cpl_hdr = 2'(cr_hdr_out);
    cr_rel.cpl_data = cr_data_out;
  end

  // register file
  function automatic logic [31:0] reg_value(input int unsigned index);
    case (index)
      REG_TMO_PRESCALE: return 32'(tmo_prescale);
      REG_TMO_LIMIT: return 32'(tmo_limit);
      REG_LIVE: return 32'(live_count);
      REG_LATE_CNT: return late_count;
      REG_UNEXP_CNT: return unexp_count;
      REG_TMO_CNT: return tmo_count;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [COUNTER_W-1:0] count_up(input logic [COUNTER_W-1:0] value,
                                                    input logic clear, input logic inc);
    logic [COUNTER_W-1:0] counted;
    // the clear selects last, so the register decode stays off the incrementer
    counted = (inc && value != '1) ? value + 1'b1 : value;
    return clear ? COUNTER_W'(inc) : counted;
  endfunction

  logic [NUM_SIDES-1:0] csr_hit;
  logic [NUM_SIDES-1:0][REG_QWORDS*2-1:0] dword_write;
  logic [NUM_SIDES-1:0][1:0] csr_offset_hi;
  logic [REG_QWORDS*2-1:0] clear_any;

  always_comb begin
    clear_any = '0;
    for (int s = 0; s < NUM_SIDES; s++) begin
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

  // host channel first, then the chassis channel
  always_comb begin
    tmo_prescale_next = tmo_prescale;
    tmo_limit_next = tmo_limit;
    for (int s = 0; s < NUM_SIDES; s++) begin
      if (dword_write[s][REG_TMO_PRESCALE]) begin
        tmo_prescale_next = (tmo_prescale_next & ~PRESCALE_W'(byte_mask(csr.strb[s][3:0]))) |
            (PRESCALE_W'(csr.wdata[s][31:0]) & PRESCALE_W'(byte_mask(csr.strb[s][3:0])));
      end
      if (dword_write[s][REG_TMO_LIMIT] && csr.strb[s][4]) tmo_limit_next = csr.wdata[s][39:32];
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
  logic late_inc_q;
  logic unexp_inc_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_inc_q  <= 1'b0;
      unexp_inc_q <= 1'b0;
    end else begin
      late_inc_q  <= late_inc;
      unexp_inc_q <= unexp_inc;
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
      tmo_count   <= count_up(tmo_count, clear_any[REG_TMO_CNT], retire_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      csr.rdata <= '0;
    end else begin
      for (int s = 0; s < NUM_SIDES; s++) begin
        csr.rdata[s] <= '0;
        if (csr_hit[s] && !csr.write[s]) begin
          csr.rdata[s] <= {
            reg_value(32'(csr_offset_hi[s]) * 2 + 1), reg_value(32'(csr_offset_hi[s]) * 2)
          };
        end
      end
    end
  end

endmodule

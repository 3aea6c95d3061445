// Proof harness of the x16 egress queues of one TX port, at full size, seen from their ports
// only: as H TX with LP in RAM, or as C TX with LP in flops when LP_FLOPS is defined

// the unit under proof, with the parameters SIDE, LP_RAM and LANES
`ifndef NK_EGRESS_X16_UNIT
`define NK_EGRESS_X16_UNIT nk_egress_q
`endif

module nk_egress_x16_formal
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    // halves a TLP may bring on its input; the trim may keep fewer
    parameter int unsigned MAX_HALVES = 3,
    // longest Length in dwords
    parameter int unsigned MAX_PAYLOAD_DW = 1024,
`ifdef LP_FLOPS
    localparam bit LP_RAM = 1'b0,
`else
    localparam bit LP_RAM = 1'b1,
`endif
    localparam side_e SIDE = LP_RAM ? SIDE_H : SIDE_C
) (
    input logic clk,

    // forwarded posted writes, completions and reads, lane 0 low
    input logic [1:0] fp_valid,
    input logic [1:0] fp_sop,
    input logic [1:0] fp_eop,
    input logic [1:0][2:0] fp_data,
    input logic [1:0][DW_CNT_W-1:0] fp_dw_count,
    input logic [1:0][10:0] fp_payload_dw,
    input logic [1:0] fp_bad,
    input logic [1:0] fp_tracked,
    input logic [1:0] fc_valid,
    input logic [1:0] fc_sop,
    input logic [1:0] fc_eop,
    input logic [1:0][2:0] fc_data,
    input logic [1:0][DW_CNT_W-1:0] fc_dw_count,
    input logic [1:0][10:0] fc_payload_dw,
    input logic [1:0] fc_bad,
    input logic [1:0] np_valid,
    input logic [1:0][2:0] np_hdr,

    // the bridge's own writes and completions
    input logic log_valid,
    input logic log_sop,
    input logic log_eop,
    input logic [2:0] log_data,
    input logic [DW_CNT_W-1:0] log_dw_count,
    input logic [10:0] log_payload_dw,
    input logic log_bad,
    input logic msg_valid,
    input logic [2:0] msg_data,
    input logic [DW_CNT_W-1:0] msg_dw_count,
    input logic [10:0] msg_payload_dw,
    input logic msg_bad,
    input logic lc_valid,
    input logic [2:0] lc_hdr,
    input logic [1:0] lc_data_dw,

    // tags, credits from TX framing, link and containment
    input logic tag_avail,
    input logic [2:0][1:0] hdr_ok,
    input logic [2:0][CR_DATA_W:0] data_next,
    input logic [2:0] data_inf,
    input logic contained,
    input logic peer_contained,
    input logic link_up,
    input logic refuse_ready
);

  localparam int unsigned LANES = 2;

  logic rst_n = 1'b0;

  always_ff @(posedge clk) rst_n <= 1'b1;

  // Three header bits mark a TLP, and the queues carry them without reading them. Bit 0 tells
  // the bridge's own TLPs from forwarded ones, so that a TX half names its queue with its
  // credit type. Bits 1 and 2 mark the older and the younger watched TLP. The rest of every
  // header and payload is zero.
  localparam int unsigned SRC_BIT = 0;
  localparam int unsigned OLDER_BIT = 1;
  localparam int unsigned YOUNGER_BIT = 2;

  nk_qwr_if #(.LANES(LANES)) fp ();
  nk_npwr_if #(.LANES(LANES)) np ();
  nk_qwr_if #(.LANES(LANES)) fc ();
  nk_qwr_if lp_log ();
  nk_qwr_if lp_msg ();
  nk_lcwr_if lc ();
  nk_tag_if tag ();
  nk_tx_if #(.LANES(LANES)) tx ();
  nk_refuse_if refuse ();

  for (genvar l = 0; l < LANES; l++) begin : g_lanes
    assign fp.valid[l] = fp_valid[l];
    assign fp.sop[l] = fp_sop[l];
    assign fp.eop[l] = fp_eop[l];
    assign fp.data[l] = DATA_W'(fp_data[l]);
    assign fp.dw_count[l] = fp_dw_count[l];
    assign fp.payload_dw[l] = fp_payload_dw[l];
    assign fp.pfx[l] = '0;
    assign fp.bad[l] = fp_bad[l];
    assign fp.tracked[l] = fp_tracked[l];
    assign fc.valid[l] = fc_valid[l];
    assign fc.sop[l] = fc_sop[l];
    assign fc.eop[l] = fc_eop[l];
    assign fc.data[l] = DATA_W'(fc_data[l]);
    assign fc.dw_count[l] = fc_dw_count[l];
    assign fc.payload_dw[l] = fc_payload_dw[l];
    assign fc.pfx[l] = '0;
    assign fc.bad[l] = fc_bad[l];
    assign fc.tracked[l] = 1'b0;
    assign np.valid[l] = np_valid[l];
    assign np.hdr[l] = HDR_W'(np_hdr[l]);
    assign np.orig_req_id[l] = '0;
    assign np.orig_tag[l] = '0;
    assign np.pfx[l] = '0;
  end

  assign lp_log.valid[0] = log_valid;
  assign lp_log.sop[0] = log_sop;
  assign lp_log.eop[0] = log_eop;
  assign lp_log.data[0] = DATA_W'(log_data);
  assign lp_log.dw_count[0] = log_dw_count;
  assign lp_log.payload_dw[0] = log_payload_dw;
  assign lp_log.pfx[0] = '0;
  assign lp_log.bad[0] = log_bad;
  assign lp_log.tracked[0] = 1'b0;
  assign lp_msg.valid[0] = msg_valid;
  assign lp_msg.sop[0] = 1'b1;
  assign lp_msg.eop[0] = 1'b1;
  assign lp_msg.data[0] = DATA_W'(msg_data);
  assign lp_msg.dw_count[0] = msg_dw_count;
  assign lp_msg.payload_dw[0] = msg_payload_dw;
  assign lp_msg.pfx[0] = '0;
  assign lp_msg.bad[0] = msg_bad;
  assign lp_msg.tracked[0] = 1'b1;
  assign lc.valid = lc_valid;
  assign lc.hdr = HDR_W'(lc_hdr);
  assign lc.data = '0;
  assign lc.data_dw = lc_data_dw;
  assign tag.avail = tag_avail;
  assign tag.tag = '0;
  assign tx.hdr_ok = hdr_ok;
  assign tx.data_next = data_next;
  assign tx.data_inf = data_inf;
  assign tx.data_clear = !rst_n || !link_up;
  assign refuse.ready = refuse_ready;

  err_event_t [LANES-1:0] err;

  `NK_EGRESS_X16_UNIT #(
      .SIDE  (SIDE),
      .LP_RAM(LP_RAM),
      .LANES (LANES)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .fp(fp),
      .np(np),
      .fc(fc),
      .lp_log(lp_log),
      .lp_log_request(lp_log.valid[0]),
      .lp_msg(lp_msg),
      .lc(lc),
      .tag(tag),
      .tx(tx),
      .contained(contained),
      .peer_contained(peer_contained),
      .link_up(link_up),
      .refuse(refuse),
      .cr_rel(),
      .trk_fp_left(),
      .err(err),
      .lp_drop_log(),
      .lp_drop_msg(),
      .flush_busy(),
      .peer_flush_busy()
  );

  function automatic logic [1:0] queue_type(input int unsigned q);
    case (q)
      Q_FP, Q_LP: return CR_P;
      Q_NP: return CR_NP;
      default: return CR_CPL;
    endcase
  endfunction

  function automatic logic queue_local(input int unsigned q);
    return q == Q_LP || q == Q_LC;
  endfunction

  // Halves a Length allows: the first half takes 48 payload bytes, every later one 64. Only
  // whether more than MAX_HALVES are allowed matters here, so the count saturates.
  function automatic logic [2:0] halves_allowed(input logic [10:0] payload_dw);
    logic [12:0] bytes;
    bytes = {payload_dw, 2'b00};
    if (bytes <= 13'd48) return 3'd1;
    if (bytes <= 13'd112) return 3'd2;
    if (bytes <= 13'd176) return 3'd3;
    return 3'd4;
  endfunction

  // data credits of 16 bytes
  function automatic logic [CR_DATA_W-1:0] credits_of(input logic [10:0] payload_dw);
    logic [12:0] bytes;
    bytes = {payload_dw, 2'b00};
    return CR_DATA_W'((bytes + 13'd15) / 13'd16);
  endfunction

  // what must wait for what: a read, a completion or a bridge-made write for an older posted
  // write, a bridge-made completion for an older forwarded one, and every queue for its own
  function automatic logic must_wait(input int unsigned younger, input int unsigned older);
    if (younger == older) return 1'b1;
    if (older == Q_FP) return younger != Q_FP;
    if (older == Q_LP) return younger inside {Q_NP, Q_FC, Q_LC};
    if (older == Q_FC) return younger == Q_LC;
    return 1'b0;
  endfunction

  // Entry slots of one cycle: FP, FC and NP per lane, then LP and LC.
  localparam int unsigned SLOTS = 8;
  localparam int unsigned S_LP = 6;
  localparam int unsigned S_LC = 7;

  function automatic int unsigned slot_queue(input int unsigned s);
    case (s)
      0, 1: return Q_FP;
      2, 3: return Q_FC;
      4, 5: return Q_NP;
      S_LP: return Q_LP;
      default: return Q_LC;
    endcase
  endfunction

  function automatic logic slot_forwarded(input int unsigned s);
    return s < S_LP;
  endfunction

  function automatic int unsigned slot_lane(input int unsigned s);
    return s % 2;
  endfunction

  // Whether a TLP entered at slot y follows one entered at slot o of the same cycle. The low
  // half comes before the high half, and a TLP counts as entered after every posted write of
  // its own cycle, as the one-lane harness has it, except a forwarded one after the high
  // half's.
  function automatic logic slot_after(input int unsigned o, input int unsigned y);
    if (slot_forwarded(o) && slot_forwarded(y)) return slot_lane(o) < slot_lane(y);
    if (slot_forwarded(o)) return 1'b1;
    if (o == S_LP) return y != S_LP;
    return 1'b0;
  endfunction

  // Input side: entries, and the trim of FP and FC as the harness models it
  logic msg_take;
  logic log_take;
  logic lc_take;

  assign msg_take = msg_valid && lp_msg.ready;
  assign log_take = log_valid && lp_log.ready;
  assign lc_take  = lc_valid && lc.ready;

  logic [SLOTS-1:0] enter;
  logic [SLOTS-1:0][2:0] enter_data;
  logic [SLOTS-1:0][CR_DATA_W-1:0] enter_need;
  logic [SLOTS-1:0] enter_last;
  logic [SLOTS-1:0] enter_nullify;

  // per forwarded queue (0 FP, 1 FC): a TLP being written, the halves given and the halves
  // its Length still allows, and its marks
  typedef struct packed {
    logic open;
    logic [1:0] given;
    logic [2:0] left;
    logic [2:0] data;
  } trim_t;

  trim_t [1:0] trim;
  trim_t [1:0] trim_next;
  // per forwarded queue and lane: a half stored, and whether it closes its TLP with nullify
  logic [1:0][1:0] half_in;
  logic [1:0][1:0] half_stored;
  logic [1:0][1:0] half_last;
  logic [1:0][1:0] half_nullify;
  logic [1:0][1:0] half_open_before;
  logic [1:0][1:0][1:0] half_given_before;
  logic [1:0][1:0][2:0] half_data_before;

  always_comb begin
    for (int f = 0; f < 2; f++) begin
      trim_t state;
      state = trim[f];
      for (int l = 0; l < LANES; l++) begin
        logic valid;
        logic sop;
        logic eop;
        logic bad;
        logic [10:0] payload_dw;
        valid = (f == 0) ? fp_valid[l] : fc_valid[l];
        sop = (f == 0) ? fp_sop[l] : fc_sop[l];
        eop = (f == 0) ? fp_eop[l] : fc_eop[l];
        bad = (f == 0) ? fp_bad[l] : fc_bad[l];
        payload_dw = (f == 0) ? fp_payload_dw[l] : fc_payload_dw[l];
        half_open_before[f][l] = state.open;
        half_given_before[f][l] = state.given;
        half_data_before[f][l] = state.data;
        half_in[f][l] = valid;
        half_stored[f][l] = 1'b0;
        half_last[f][l] = 1'b0;
        half_nullify[f][l] = 1'b0;
        if (valid && sop) begin
          logic [2:0] allowed;
          allowed = halves_allowed(payload_dw);
          half_stored[f][l] = 1'b1;
          half_last[f][l] = eop || allowed == 3'd1;
          half_nullify[f][l] = (eop && bad) || (!eop && allowed == 3'd1);
          state.open = !eop;
          state.given = 2'd1;
          state.left = allowed - 3'd1;
          state.data = (f == 0) ? fp_data[l] : fc_data[l];
        end else if (valid) begin
          half_stored[f][l] = state.left != '0;
          if (state.left != '0) begin
            state.left = state.left - 3'd1;
            half_last[f][l] = eop || state.left == '0;
            half_nullify[f][l] = (eop && bad) || (!eop && state.left == '0);
          end
          state.open  = !eop;
          state.given = state.given + 2'd1;
        end
      end
      trim_next[f] = state;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) trim <= '0;
    else trim <= trim_next;
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      enter[l] = fp_valid[l] && fp_sop[l];
      enter_data[l] = fp_data[l];
      enter_need[l] = credits_of(fp_payload_dw[l]);
      enter_last[l] = half_last[0][l];
      enter_nullify[l] = half_nullify[0][l];
      enter[2+l] = fc_valid[l] && fc_sop[l];
      enter_data[2+l] = fc_data[l];
      enter_need[2+l] = credits_of(fc_payload_dw[l]);
      enter_last[2+l] = half_last[1][l];
      enter_nullify[2+l] = half_nullify[1][l];
      enter[4+l] = np_valid[l];
      enter_data[4+l] = np_hdr[l];
      enter_need[4+l] = '0;
      enter_last[4+l] = 1'b1;
      enter_nullify[4+l] = 1'b0;
    end
    enter[S_LP] = msg_take || (log_take && log_sop);
    enter_data[S_LP] = msg_take ? msg_data : log_data;
    enter_need[S_LP] = msg_take ? credits_of(msg_payload_dw) : credits_of(log_payload_dw);
    enter_last[S_LP] = msg_take || log_eop;
    enter_nullify[S_LP] = msg_take ? msg_bad : log_eop && log_bad;
    enter[S_LC] = lc_take;
    enter_data[S_LC] = lc_hdr;
    enter_need[S_LC] = CR_DATA_W'(lc_data_dw != 2'd0);
    enter_last[S_LC] = 1'b1;
    enter_nullify[S_LC] = 1'b0;
  end

  // the log writer's record being written
  logic log_open;
  logic [1:0] log_given;
  logic [2:0] log_marks;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_open  <= 1'b0;
      log_given <= '0;
      log_marks <= '0;
    end else if (log_take) begin
      log_open  <= !log_eop;
      log_given <= log_sop ? 2'd1 : log_given + 2'd1;
      if (log_sop) log_marks <= log_data;
    end
  end

  // The two watched TLPs (0 older, 1 younger): entry slot, halves stored, and on TX whether
  // they started, are being sent or were dropped, with the halves sent so far.
  typedef struct packed {
    logic entered;
    logic [2:0] queue;
    logic lane;
    logic writing;
    logic [2:0] stored;
    logic closed;
    logic nullify;
    logic [CR_DATA_W-1:0] need;
    logic started;
    logic sending;
    logic [2:0] sent;
    logic dropped;
  } watch_t;

  localparam int unsigned OLDER = 0;
  localparam int unsigned YOUNGER = 1;

  watch_t [1:0] watch;
  watch_t [1:0] watch_in;
  logic [1:0][SLOTS-1:0] marked_entry;
  logic older_enters;

  function automatic int unsigned mark_bit(input int unsigned w);
    return (w == OLDER) ? OLDER_BIT : YOUNGER_BIT;
  endfunction

  function automatic watch_t watch_entry(input int unsigned s);
    watch_t entry;
    entry = '0;
    entry.entered = 1'b1;
    entry.queue = 3'(slot_queue(s));
    entry.lane = 1'(slot_lane(s));
    entry.writing = !enter_last[s];
    entry.stored = 3'd1;
    entry.closed = enter_last[s];
    entry.nullify = enter_nullify[s];
    entry.need = enter_need[s];
    return entry;
  endfunction

  // input side of the watched TLPs: entries, and later halves in lane order
  always_comb begin
    watch_in = watch;
    for (int w = 0; w < 2; w++) begin
      for (int s = 0; s < SLOTS; s++) marked_entry[w][s] = enter[s] && enter_data[s][mark_bit(w)];
      for (int f = 0; f < 2; f++) begin
        for (int l = 0; l < LANES; l++) begin
          int unsigned s;
          int unsigned queue;
          s = 2 * f + l;
          queue = slot_queue(s);
          if (marked_entry[w][s]) begin
            watch_in[w] = watch_entry(s);
          end else if (watch_in[w].writing && watch_in[w].queue == 3'(queue) &&
                       half_stored[f][l]) begin
            watch_in[w].stored  = watch_in[w].stored + 3'd1;
            watch_in[w].writing = !half_last[f][l];
            watch_in[w].closed  = half_last[f][l];
            watch_in[w].nullify = half_nullify[f][l];
          end
        end
      end
      for (int s = 4; s < SLOTS; s++) begin
        if (marked_entry[w][s]) watch_in[w] = watch_entry(s);
      end
      if (watch[w].writing && watch[w].queue == 3'(Q_LP) && log_take && !log_sop) begin
        watch_in[w].stored  = watch[w].stored + 3'd1;
        watch_in[w].writing = !log_eop;
        watch_in[w].closed  = log_eop;
        watch_in[w].nullify = log_eop && log_bad;
      end
    end
    older_enters = marked_entry[OLDER] != '0;
  end

  // TX side, half by half in order, with whether a TLP is open on TX before each half
  logic tx_open;
  logic [LANES:0] open_before;
  logic [LANES-1:0] tx_start;
  logic [LANES-1:0][2:0] tx_queue;
  logic [LANES-1:0][1:0][2:0] tx_marks_q;
  watch_t [LANES:0][1:0] watch_tx;
  logic [LANES-1:0][1:0] watched_start;
  logic [LANES-1:0][1:0] watched_ok;
  logic [LANES-1:0] frame_ok;
  logic [LANES-1:0] older_gone_before;
  logic [LANES-1:0][1:0] dropped_now;

  function automatic logic [2:0] half_marks(input int unsigned h);
    return tx.data[h*DATA_W+:3];
  endfunction

  // a forwarded write or read dropped by the flush is reported with its header
  always_comb begin
    for (int h = 0; h < LANES; h++) begin
      for (int w = 0; w < 2; w++) begin
        dropped_now[h][w] = err[h].valid && err[h].etype == ERR_CONTAINED_DROP &&
            err[h].hdr[mark_bit(w)];
      end
    end
  end

  always_comb begin
    open_before[0] = tx_open;
    watch_tx[0] = watch;
    for (int h = 0; h < LANES; h++) begin
      logic valid;
      logic sop;
      logic eop;
      logic [2:0] marks;
      valid = tx.valid[h];
      sop = tx.sop[h];
      eop = tx.eop[h];
      marks = half_marks(h);
      tx_start[h] = valid && sop;
      tx_queue[h] = '0;
      case (tx.cr_type[h])
        CR_P: tx_queue[h] = marks[SRC_BIT] ? 3'(Q_LP) : 3'(Q_FP);
        CR_NP: tx_queue[h] = 3'(Q_NP);
        default: tx_queue[h] = marks[SRC_BIT] ? 3'(Q_LC) : 3'(Q_FC);
      endcase

      // a TLP's halves follow each other with no gap, in the order low, high, next low, and
      // nullify comes only with an eop
      frame_ok[h] = (open_before[h] ? valid && !sop : !valid || sop) && (!tx.nullify[h] ||
          (valid && eop)) && (!valid || tx.cr_type[h] != 2'd3);
      open_before[h+1] = valid ? !eop : open_before[h];

      // The older watched TLP has left before this half: started, or dropped by the flush.
      // A drop counts for the whole beat, because a dropped TLP is not seen on TX at all.
      older_gone_before[h] = watch_tx[h][OLDER].started || watch[OLDER].dropped ||
          dropped_now[0][OLDER] || dropped_now[1][OLDER];

      watch_tx[h+1] = watch_tx[h];
      for (int w = 0; w < 2; w++) begin
        watch_t seen;
        logic [2:0] count;
        seen = watch_tx[h][w];
        watched_start[h][w] = tx_start[h] && marks[mark_bit(w)];
        watched_ok[h][w] = 1'b1;
        if (watched_start[h][w]) begin
          // first half: once only, from the queue it entered, charged what its Length needs
          count = 3'd1;
          watched_ok[h][w] = seen.entered && !seen.started && !seen.dropped &&
              tx_queue[h] == seen.queue && tx.cr_type[h] == queue_type(seen.queue) &&
              tx.cr_data[h] == seen.need && count <= seen.stored && eop ==
              (seen.closed && count == seen.stored) && (!eop || tx.nullify[h] == seen.nullify);
          watch_tx[h+1][w].started = 1'b1;
          watch_tx[h+1][w].sending = !eop;
          watch_tx[h+1][w].sent = count;
        end else if (seen.sending) begin
          // later halves: marked, as many as were stored, eop and nullify on the last
          count = seen.sent + 3'd1;
          watched_ok[h][w] = valid && !sop && marks[mark_bit(w)] &&
              tx.cr_type[h] == queue_type(seen.queue) && count <= seen.stored && eop ==
              (seen.closed && count == seen.stored) && (!eop || tx.nullify[h] == seen.nullify);
          watch_tx[h+1][w].sending = valid && !eop;
          watch_tx[h+1][w].sent = count;
        end else if (valid && marks[mark_bit(w)]) begin
          // no marked half outside the watched TLP
          watched_ok[h][w] = 1'b0;
        end

        if (dropped_now[h][w]) watch_tx[h+1][w].dropped = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_open <= 1'b0;
    end else begin
      tx_open <= open_before[LANES];
    end
  end

  // the watched TLPs after this cycle's entries, halves and drops
  watch_t [1:0] watch_next;

  always_comb begin
    for (int w = 0; w < 2; w++) begin
      watch_next[w] = watch_in[w];
      watch_next[w].started = watch_tx[LANES][w].started;
      watch_next[w].sending = watch_tx[LANES][w].sending;
      watch_next[w].sent = watch_tx[LANES][w].sent;
      watch_next[w].dropped = watch_tx[LANES][w].dropped;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watch <= '0;
    end else begin
      watch <= watch_next;
    end
  end

  // Containment can drop the older TLP without a report (LP, FC, LC). Order against it is
  // then not checked once the side or its peer was contained after it entered.
  logic older_void;
  logic older_void_next;

  assign older_void_next = older_void || (watch_in[OLDER].entered &&
      (contained || peer_contained) && !(watch_in[OLDER].queue inside {3'(Q_FP), 3'(Q_NP)}));

  always_ff @(posedge clk) begin
    if (!rst_n) older_void <= 1'b0;
    else older_void <= older_void_next;
  end

  // Credits as the arbiter saw them when it granted what is on TX now: header credits for one
  // or two TLPs, and the data credits TX framing held less the charges already on TX.
  logic [2:0][1:0] sop_count;
  logic [2:0][CR_DATA_W+1:0] sop_data;
  logic [2:0][1:0] hdr_allowed;
  logic [2:0][CR_DATA_W+1:0] data_allowed;
  logic [2:0] inf_at_grant;
  logic [2:0] inf_q;
  logic [2:0][CR_DATA_W:0] data_next_q;
  logic clear_q;

  always_comb begin
    for (int t = 0; t < 3; t++) begin
      sop_count[t] = '0;
      sop_data[t]  = '0;
      for (int h = 0; h < LANES; h++) begin
        if (tx_start[h] && tx.cr_type[h] == 2'(t)) begin
          sop_count[t] += 2'd1;
          sop_data[t] += (CR_DATA_W + 2)'(tx.cr_data[h]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hdr_allowed <= '0;
      data_allowed <= '0;
      inf_at_grant <= '0;
      inf_q <= '0;
      data_next_q <= '0;
      clear_q <= 1'b1;
    end else begin
      data_next_q <= data_next;
      clear_q <= tx.data_clear;
      inf_q <= data_inf;
      for (int t = 0; t < 3; t++) begin
        logic [CR_DATA_W+1:0] held;
        hdr_allowed[t] <= hdr_ok[t][1] ? 2'd2 : (hdr_ok[t][0] ? 2'd1 : 2'd0);
        held = clear_q ? '0 : (CR_DATA_W + 2)'(data_next_q[t]);
        data_allowed[t] <= (held >= sop_data[t]) ? held - sop_data[t] : '0;
        inf_at_grant[t] <= data_inf[t];
      end
    end
  end

  // Environment
  logic frames_ok;
  logic halves_ok;
  logic sources_ok;
  logic lengths_ok;
  logic credits_ok;
  logic marks_ok;

  always_comb begin
    // RX framing and translation deliver a forwarded TLP's halves back to back in lane order,
    // first half with sop, at most MAX_HALVES of them, each with the TLP's marks
    frames_ok = 1'b1;
    for (int f = 0; f < 2; f++) begin
      for (int l = 0; l < LANES; l++) begin
        logic valid;
        logic sop;
        logic eop;
        logic [2:0] data;
        valid = (f == 0) ? fp_valid[l] : fc_valid[l];
        sop   = (f == 0) ? fp_sop[l] : fc_sop[l];
        eop   = (f == 0) ? fp_eop[l] : fc_eop[l];
        data  = (f == 0) ? fp_data[l] : fc_data[l];
        frames_ok &= half_open_before[f][l] ? valid && !sop && data == half_data_before[f][l] &&
            (32'(half_given_before[f][l]) < MAX_HALVES - 1 || eop) : !valid || sop;
      end
    end
    // the log writer sends a record of up to MAX_HALVES halves, sop first; C TX has none
    frames_ok &= !log_valid || (log_open ? !log_sop && log_data == log_marks &&
        (32'(log_given) < MAX_HALVES - 1 || log_eop) : log_sop);
    frames_ok &= LP_RAM || !log_valid;

    // one TLP per RX half, and forwarded TLPs are not the bridge's own
    halves_ok  = 1'b1;
    sources_ok = 1'b1;
    lengths_ok = 1'b1;
    for (int l = 0; l < LANES; l++) begin
      halves_ok &= 2'(fp_valid[l]) + 2'(fc_valid[l]) + 2'(np_valid[l]) <= 2'd1;
      sources_ok &= !(fp_valid[l] && fp_data[l][SRC_BIT]) &&
          !(fc_valid[l] && fc_data[l][SRC_BIT]) && !(np_valid[l] && np_hdr[l][SRC_BIT]);
      lengths_ok &= fp_payload_dw[l] <= 11'(MAX_PAYLOAD_DW) &&
          fc_payload_dw[l] <= 11'(MAX_PAYLOAD_DW);
    end
    sources_ok &= (!log_valid || log_data[SRC_BIT]) && (!msg_valid || msg_data[SRC_BIT]) &&
        (!lc_valid || lc_hdr[SRC_BIT]);
    lengths_ok &= log_payload_dw <= 11'(MAX_PAYLOAD_DW) && msg_payload_dw <= 11'(MAX_PAYLOAD_DW);

    // TX framing: credit for two implies credit for one, and none while the link is down.
    // Data credits fit the field, are lost only by a charge, a link down or an infinite
    // type, which reads as zero, and a type turns infinite or finite only as the link comes
    // up, since the controller grants its credits once per link up.
    credits_ok = 1'b1;
    for (int t = 0; t < 3; t++) begin
      credits_ok &= (!hdr_ok[t][1] || hdr_ok[t][0]) && (link_up || !hdr_ok[t][0]);
      credits_ok &= data_next[t] < (CR_DATA_W + 1)'(1 << CR_DATA_W);
      credits_ok &= !(tx.data_clear || data_inf[t]) || data_next[t] == '0;
      credits_ok &= clear_q || data_inf[t] == inf_q[t];
      credits_ok &= tx.data_clear || clear_q || data_inf[t] ||
          (CR_DATA_W + 2)'(data_next[t]) + sop_data[t] >= (CR_DATA_W + 2)'(data_next_q[t]);
    end

    // Each mark is on one TLP at most, never both on one, and the younger enters after the
    // older in ingress order.
    marks_ok = 1'b1;
    for (int w = 0; w < 2; w++) begin
      logic [3:0] count;
      count = '0;
      for (int s = 0; s < SLOTS; s++) count += 4'(marked_entry[w][s]);
      marks_ok &= count <= 4'd1 && !(watch[w].entered && count != '0);
    end
    for (int s = 0; s < SLOTS; s++) begin
      logic ordered;
      ordered = watch[OLDER].entered;
      for (int o = 0; o < SLOTS; o++) ordered |= marked_entry[OLDER][o] && slot_after(o, s);
      marks_ok &= !(marked_entry[OLDER][s] && marked_entry[YOUNGER][s]);
      marks_ok &= !marked_entry[YOUNGER][s] || ordered;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume_frames : assume (frames_ok);
      assume_one_per_half : assume (halves_ok);
      assume_sources : assume (sources_ok);
      assume_legal_length : assume (lengths_ok);
      assume_hdr_ok : assume (credits_ok);
      assume_marks : assume (marks_ok);
    end
  end

  // Properties
  logic header_ok;
  logic data_ok;
  logic charge_ok;

  always_comb begin
    header_ok = 1'b1;
    data_ok   = 1'b1;
    charge_ok = 1'b1;
    for (int t = 0; t < 3; t++) begin
      header_ok &= sop_count[t] <= hdr_allowed[t];
      data_ok &= inf_at_grant[t] || sop_data[t] <= data_allowed[t];
      charge_ok &= 2'(tx.charge[t]) == sop_count[t] &&
          (CR_DATA_W + 2)'(tx.charge_data[t]) == sop_data[t];
    end
  end

  logic [LANES-1:0] passed_older;

  always_comb begin
    for (int h = 0; h < LANES; h++) begin
      passed_older[h] = watched_start[h][YOUNGER] && !older_gone_before[h] && !older_void &&
          must_wait(32'(watch[YOUNGER].queue), 32'(watch[OLDER].queue));
    end
  end

  logic older_posted;

  assign older_posted = watch[OLDER].queue inside {3'(Q_FP), 3'(Q_LP)};

  always_comb begin
    if (rst_n) begin
      // nothing passes an older posted write, in either half
      read_after_posted :
      assert (!(passed_older != '0 && older_posted && watch[YOUNGER].queue == 3'(Q_NP)));
      completion_after_posted :
      assert (!(passed_older != '0 && older_posted &&
          watch[YOUNGER].queue inside {3'(Q_FC), 3'(Q_LC)}));
      local_write_after_forwarded :
      assert (!(passed_older != '0 && watch[OLDER].queue == 3'(Q_FP) &&
          watch[YOUNGER].queue == 3'(Q_LP)));
      local_completion_after_forwarded :
      assert (!(passed_older != '0 && watch[OLDER].queue == 3'(Q_FC) &&
          watch[YOUNGER].queue == 3'(Q_LC)));
      // each queue in order, the low half's TLP before the high half's
      queue_order : assert (!(passed_older != '0 && watch[OLDER].queue == watch[YOUNGER].queue));

      // a watched TLP leaves once, whole, back to back, from its own queue with its charge
      watched_whole : assert (watched_ok == '1);
      halves_back_to_back : assert (frame_ok == '1);
      one_read_per_beat :
      assert (!(tx_start == 2'b11 && tx.cr_type[0] == CR_NP && tx.cr_type[1] == CR_NP));

      // one credit check for both grants of a beat
      header_credit : assert (header_ok);
      data_credit : assert (data_ok);
      charge_named : assert (charge_ok);
    end
  end

  // Reachability

  // FP halves held, counted while nothing was contained, and FP TLPs between the watched two
  logic contain_seen;
  logic [6:0] fp_held;
  logic [2:0] fp_between;
  logic [1:0] fp_out;
  logic [1:0] fp_stored_now;

  always_comb begin
    fp_out = '0;
    for (int h = 0; h < LANES; h++) fp_out += 2'(tx.valid[h] && tx_queue[h] == 3'(Q_FP));
    fp_stored_now = 2'(half_stored[0][0]) + 2'(half_stored[0][1]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contain_seen <= 1'b0;
      fp_held <= '0;
      fp_between <= '0;
    end else begin
      contain_seen <= contain_seen || contained || peer_contained || !link_up;
      fp_held <= fp_held + 7'(fp_stored_now) - 7'(fp_out);
      if (watch[OLDER].entered && !watch[YOUNGER].entered && watch[OLDER].queue == 3'(Q_FP))
        fp_between <= fp_between + 3'(enter[0]) + 3'(enter[1]);
    end
  end

  // the younger is the FP TLP right behind the older, and was whole at the grant
  logic next_fp_pair;
  logic younger_whole_q;
  logic one_starts;

  always_ff @(posedge clk) begin
    if (!rst_n) younger_whole_q <= 1'b0;
    else younger_whole_q <= watch[YOUNGER].closed && watch[YOUNGER].stored == 3'd1;
  end

  assign next_fp_pair = watch[OLDER].queue == 3'(Q_FP) && watch[YOUNGER].queue == 3'(Q_FP) &&
      watch[YOUNGER].entered && (fp_between == '0 || (watch[OLDER].lane == 1'b0 &&
      watch[YOUNGER].lane == 1'b1));
  assign one_starts = watched_start[0][OLDER] && tx.eop[0] && !tx_start[1] &&
      !watch[YOUNGER].started && next_fp_pair && younger_whole_q && !contain_seen;

  always_comb begin
    if (rst_n) begin
      cover_two_fp_starts :
      cover (tx_start == 2'b11 && tx_queue[0] == 3'(Q_FP) && tx_queue[1] == 3'(Q_FP));
      cover_two_fc_starts :
      cover (tx_start == 2'b11 && tx_queue[0] == 3'(Q_FC) && tx_queue[1] == 3'(Q_FC));
      cover_write_and_completion :
      cover (tx_start == 2'b11 && tx_queue[0] == 3'(Q_FP) && tx_queue[1] == 3'(Q_FC));
      // a TLP written from the high half leaves from the low half, with a later half behind
      cover_high_to_low :
      cover (watched_start[0][OLDER] && watch[OLDER].lane && !tx.eop[0] &&
          watch[OLDER].queue == 3'(Q_FP));
      // posted writes pass a read and a completion that wait
      cover_write_passes_read :
      cover ((watched_start[0][YOUNGER] || watched_start[1][YOUNGER]) &&
          watch[YOUNGER].queue == 3'(Q_FP) && watch[OLDER].queue == 3'(Q_NP) &&
          !watch[OLDER].started && !contain_seen);
      cover_write_passes_completion :
      cover ((watched_start[0][YOUNGER] || watched_start[1][YOUNGER]) &&
          watch[YOUNGER].queue == 3'(Q_FP) && watch[OLDER].queue == 3'(Q_FC) &&
          !watch[OLDER].started && !contain_seen);
      // a read from the high half after a write from the low half of the same beat
      cover_read_behind_write_in_beat :
      cover ((watched_start[0][YOUNGER] || watched_start[1][YOUNGER]) &&
          watch[YOUNGER].queue == 3'(Q_NP) && watch[OLDER].queue == 3'(Q_FP) &&
          watch[OLDER].lane == 1'b0 && watch[YOUNGER].lane == 1'b1);
      cover_local_write_behind_write :
      cover ((watched_start[0][YOUNGER] || watched_start[1][YOUNGER]) &&
          watch[YOUNGER].queue == 3'(Q_LP) && watch[OLDER].queue == 3'(Q_FP) && !contain_seen);
      // two FP TLPs ready, header credit for one of them only, and the data credits of the
      // first and not of both
      cover_header_for_one : cover (one_starts && hdr_allowed[CR_P] == 2'd1);
      cover_data_for_one :
      cover (one_starts && hdr_allowed[CR_P] == 2'd2 && !inf_at_grant[CR_P] &&
          data_allowed[CR_P] < (CR_DATA_W + 2)'(watch[OLDER].need) +
          (CR_DATA_W + 2)'(watch[YOUNGER].need));
      // a completion waits behind a posted write while FP holds more than its six-entry
      // output buffer
      cover_fp_beyond_buffer :
      cover (fp_held >= 7'd7 && watch[YOUNGER].entered && !watch[YOUNGER].started &&
          watch[YOUNGER].queue == 3'(Q_FC) && watch[OLDER].queue == 3'(Q_FP) &&
          !watch[OLDER].started && !contain_seen);
      // a forwarded write dropped by the flush, and a younger TLP leaving after it
      cover_dropped_then_younger :
      cover ((watched_start[0][YOUNGER] || watched_start[1][YOUNGER]) &&
          watch[OLDER].dropped && watch[OLDER].queue == 3'(Q_FP) &&
          watch[YOUNGER].queue == 3'(Q_LC));
    end
  end

endmodule

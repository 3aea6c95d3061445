// Egress queues of one TX port in the x16 build. FP, FC and LP on H TX hold beat halves in
// two banks, keep each TLP's half layout, and give the arbiter their first halves, so that TX
// only chooses which queue half goes to which output half. FP and FC take two halves and NP two
// headers per cycle, and entries from the high half are stamped after a posted write from the
// low half of the same beat. A TLP may start only when its later halves can follow back to
// back, which for cut-through means that its second half must already be in the queue when it
// is to leave in the same beat as its first.
module nk_egress_wide
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit LP_RAM = 1'b1,
    parameter int unsigned LANES = 2
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.dst fp,
    nk_npwr_if.dst np,
    nk_qwr_if.dst fc,
    nk_qwr_if.dst lp_log,
    nk_qwr_if.dst lp_msg,
    nk_lcwr_if.dst lc,
    nk_tag_if.queue tag,
    nk_tx_if.queue tx,
    input logic contained,
    input logic peer_contained,
    input logic link_up,
    nk_refuse_if.src refuse,
    output cr_rel_t cr_rel,
    output logic [LANES-1:0] trk_fp_left,
    output err_event_t [LANES-1:0] err,
    output logic lp_drop_log,
    output logic lp_drop_msg,
    output logic flush_busy,
    output logic peer_flush_busy
);

  localparam side_e PEER = side_e'(~SIDE);

  localparam int unsigned OWED_W = CR_DATA_W + 2;
  localparam int unsigned REL_DATA_MAX = 127;
  localparam int unsigned FP_HALVES = LANES * FP_BEATS;
  localparam int unsigned FC_HALVES = LANES * FC_BEATS;
  // LP takes no RX credit and keeps the x8 room of 128 beats and 32 TLPs, here in halves,
  // because that room decides when a drain ends and when an MSI-X message waits
  localparam int unsigned LP_HALVES = LP_BEATS;
  localparam int unsigned NP_DEPTH = LANES * NP_ENTRIES;
  localparam int unsigned FC_TABLE = LANES * FC_TLPS;
  localparam int unsigned LP_TABLE = LP_TLPS;

  typedef struct packed {
    pfx_t  pfx;
    beat_t beat;
  } fp_entry_t;

  typedef struct packed {
    pfx_t pfx;
    logic [PCIE_TAG_W-1:0] orig_tag;
    logic [15:0] orig_req_id;
    logic [HDR_W-1:0] hdr;
  } np_entry_t;

  // what the arbiter sees of each queue
  logic [NUM_QUEUES-1:0][1:0] head_valid;
  beat_t [NUM_QUEUES-1:0][1:0] head;
  pfx_t [NUM_QUEUES-1:0][1:0] head_pfx;
  logic [NUM_QUEUES-1:0][1:0][1:0] can_start;
  logic [NUM_QUEUES-1:0][1:0] eligible;
  logic [NUM_QUEUES-1:0] drop_ok;
  logic [NUM_QUEUES-1:0][1:0] pop_count;
  logic [NUM_QUEUES-1:0][1:0] start_count;
  logic [1:0] slot_start;
  logic [1:0][NUM_QUEUES-1:0] slot_queue;
  logic [1:0] slot_position;
  logic [1:0] slot_drop;
  logic [1:0] half_used;
  logic [1:0][NUM_QUEUES-1:0] half_queue;
  logic [1:0] half_position;
  logic dropping;

  // starts of each queue's TLPs this beat, sent or dropped
  logic [NUM_QUEUES-1:0] started;
  logic [NUM_QUEUES-1:0] drop_started;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      started[q] = start_count[q] != '0;
      drop_started[q] = 1'b0;
      for (int h = 0; h < 2; h++)
      drop_started[q] |= slot_start[h] && slot_queue[h][q] && slot_drop[h];
    end
  end

  // TLP write and read counts of the stamped queues. An entry written from lane l is stamped
  // with the FP writes of lanes up to l, and a bridge-made entry with all of the beat's.
  count_t fp_wr;
  count_t fp_rd;
  count_t lp_wr;
  count_t lp_rd;
  count_t fc_wr;
  count_t fc_rd;
  count_t [1:0] fp_wr_lane;
  count_t fp_wr_next;
  count_t lp_wr_next;
  count_t fc_wr_next;
  logic [1:0] fp_sop;
  logic [1:0] fc_sop;
  logic lp_wr_sop;

  assign fp_sop = fp.valid & fp.sop;
  assign fc_sop = fc.valid & fc.sop;
  assign fp_wr_lane[0] = fp_wr + count_t'(fp_sop[0]);
  assign fp_wr_lane[1] = fp_wr_lane[0] + count_t'(fp_sop[1]);
  assign fp_wr_next = fp_wr_lane[1];
  assign lp_wr_next = lp_wr + count_t'(lp_wr_sop);
  assign fc_wr_next = fc_wr + count_t'(fc_sop[0]) + count_t'(fc_sop[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_wr <= '0;
      fp_rd <= '0;
      lp_wr <= '0;
      lp_rd <= '0;
      fc_wr <= '0;
      fc_rd <= '0;
    end else begin
      fp_wr <= fp_wr_next;
      fp_rd <= fp_rd + count_t'(start_count[Q_FP]);
      lp_wr <= lp_wr_next;
      lp_rd <= lp_rd + count_t'(start_count[Q_LP]);
      fc_wr <= fc_wr_next;
      fc_rd <= fc_rd + count_t'(start_count[Q_FC]);
    end
  end

  // eop halves written and popped, for the whole-TLP test below
  function automatic logic [1:0] eops_popped(input logic [NUM_QUEUES-1:0] queue,
                                             input beat_t [1:0] halves);
    logic [1:0] count;
    count = '0;
    for (int h = 0; h < 2; h++) begin
      if (half_used[h] && (half_queue[h] & queue) != '0 && halves[half_position[h]].eop) begin
        count += 2'd1;
      end
    end
    return count;
  endfunction

  // A TLP at position p of a half queue may start in output half h when the halves it needs in
  // this beat are at the head and the rest can follow. That holds for a one-half TLP, and for
  // a TLP written whole whose last half is at the head or whose first four halves (three when
  // it starts in the high half) are held, counting those read from the banks in the last
  // cycle, since the banks then keep up at two halves per cycle. It also holds while nothing
  // is in the banks or goes into them in this cycle, because every later half then comes
  // through the bypass a cycle after it is written and the buffer never fills again behind the
  // TLP. A TLP starting in the high half behind another queue's TLP takes one half of its
  // queue in the beat, so there the buffer must also keep a place free after this cycle's
  // pushes.
  function automatic logic [1:0][1:0] half_q_start(
      input logic [3:0] valid, input beat_t [3:0] halves, input logic [2:0] held,
      input logic bypass_only, input logic room_after_one, input count_t done);
    logic [1:0][1:0] result;
    for (int p = 0; p < 2; p++) begin
      logic sop;
      logic single;
      logic end_seen;
      logic whole_low;
      logic whole_high;
      sop = valid[p] && halves[p].sop;
      single = halves[p].eop;
      end_seen = 1'b0;
      for (int k = p; k < 4; k++) end_seen |= valid[k] && halves[k].eop;
      whole_low = done > count_t'(p) && (held >= 3'(p + 4) || end_seen);
      whole_high = done > count_t'(p) && (held >= 3'(p + 3) || end_seen);
      result[p][0] = sop && (single ? valid[p] : valid[p+1]) &&
          (single || bypass_only || whole_low);
      result[p][1] = sop && (single || whole_high || (bypass_only && (p == 1 || room_after_one)));
    end
    return result;
  endfunction

  // FP
  logic [1:0] fp_write;
  beat_t [1:0] fp_half;
  fp_entry_t [1:0] fp_push;
  fp_entry_t [3:0] fp_entry;
  beat_t [3:0] fp_heads;
  logic [3:0] fp_valid;
  logic [2:0] fp_held;
  logic fp_bypass_only;
  logic fp_room;
  logic fp_empty;
  count_t fp_eops_in;
  count_t fp_eops_out;

  nk_egress_wide_trim u_fp_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fp.valid),
      .sop(fp.sop),
      .eop(fp.eop),
      .data(fp.data),
      .dw_count(fp.dw_count),
      .payload_dw(fp.payload_dw),
      .bad(fp.bad),
      .tracked(fp.tracked),
      .write(fp_write),
      .half(fp_half)
  );

  assign fp.ready = 1'b1;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      fp_push[l] = '{pfx: fp.sop[l] ? fp.pfx[l] : '0, beat: fp_half[l]};
    end
  end

  nk_egress_half_q #(
      .WIDTH($bits(fp_entry_t)),
      .DEPTH(FP_HALVES),
      .CTRL_LSB($bits(beat_t) - 4 - CR_DATA_W),
      .CTRL_W(4 + CR_DATA_W)
  ) u_fp (
      .clk(clk),
      .rst_n(rst_n),
      .push(fp_write),
      .push_data(fp_push),
      .pop_count(pop_count[Q_FP]),
      .head_valid(fp_valid),
      .head_data(fp_entry),
      .held(fp_held),
      .bypass_only(fp_bypass_only),
      .held_with_push_below_six(fp_room),
      .empty(fp_empty)
  );

  always_comb begin
    for (int k = 0; k < 4; k++) fp_heads[k] = fp_entry[k].beat;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fp_eops_in  <= '0;
      fp_eops_out <= '0;
    end else begin
      fp_eops_in <= fp_eops_in + count_t'(fp_write[0] && fp_half[0].eop) +
          count_t'(fp_write[1] && fp_half[1].eop);
      fp_eops_out <= fp_eops_out + count_t'(eops_popped(NUM_QUEUES'(1 << Q_FP), fp_heads[1:0]));
    end
  end

  assign head_valid[Q_FP] = fp_valid[1:0];
  assign head[Q_FP] = fp_heads[1:0];
  assign head_pfx[Q_FP] = {fp_entry[1].pfx, fp_entry[0].pfx};
  assign can_start[Q_FP] = half_q_start(
      fp_valid, fp_heads, fp_held, fp_bypass_only, fp_room, fp_eops_in - fp_eops_out
  );
  assign eligible[Q_FP] = 2'b11;

  // FC, stamped with FP and LP
  logic [1:0] fc_write;
  beat_t [1:0] fc_half;
  beat_t [3:0] fc_heads;
  logic [3:0] fc_valid;
  logic [2:0] fc_held;
  logic fc_bypass_only;
  logic fc_room;
  logic fc_empty;
  count_t fc_eops_in;
  count_t fc_eops_out;
  logic [1:0] fc_reached;

  nk_egress_wide_trim u_fc_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fc.valid),
      .sop(fc.sop),
      .eop(fc.eop),
      .data(fc.data),
      .dw_count(fc.dw_count),
      .payload_dw(fc.payload_dw),
      .bad(fc.bad),
      .tracked(2'b00),
      .write(fc_write),
      .half(fc_half)
  );

  assign fc.ready = 1'b1;

  nk_egress_half_q #(
      .WIDTH($bits(beat_t)),
      .DEPTH(FC_HALVES),
      .CTRL_LSB($bits(beat_t) - 4 - CR_DATA_W),
      .CTRL_W(4 + CR_DATA_W)
  ) u_fc (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc_write),
      .push_data(fc_half),
      .pop_count(pop_count[Q_FC]),
      .head_valid(fc_valid),
      .head_data(fc_heads),
      .held(fc_held),
      .bypass_only(fc_bypass_only),
      .held_with_push_below_six(fc_room),
      .empty(fc_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fc_eops_in  <= '0;
      fc_eops_out <= '0;
    end else begin
      fc_eops_in <= fc_eops_in + count_t'(fc_write[0] && fc_half[0].eop) +
          count_t'(fc_write[1] && fc_half[1].eop);
      fc_eops_out <= fc_eops_out + count_t'(eops_popped(NUM_QUEUES'(1 << Q_FC), fc_heads[1:0]));
    end
  end

  nk_egress_wide_stamps #(
      .ENTRIES(FC_TABLE),
      .SOURCES(2)
  ) u_fc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc_sop),
      .push_stamp('{'{lp_wr_next, fp_wr_lane[1]}, '{lp_wr_next, fp_wr_lane[0]}}),
      .pop_count(start_count[Q_FC]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start_count[Q_LP], start_count[Q_FP]}),
      .head_reached(fc_reached)
  );

  assign head_valid[Q_FC] = fc_valid[1:0];
  assign head[Q_FC] = fc_heads[1:0];
  assign head_pfx[Q_FC] = '0;
  assign can_start[Q_FC] = half_q_start(
      fc_valid, fc_heads, fc_held, fc_bypass_only, fc_room, fc_eops_in - fc_eops_out
  );

  // The second FC TLP of a beat uses the second stamp entry only when the first is a TLP that
  // has not started; behind a TLP in progress the head TLP is at position 1.
  logic fc_first_open;

  assign fc_first_open  = fc_valid[0] && !fc_heads[0].sop;
  assign eligible[Q_FC] = fc_first_open ? {fc_reached[0], fc_reached[0]} : fc_reached;

  // LP, stamped with FP; a TLP may start once its last half is in
  logic lp_full_tlp;
  logic [1:0] lp_reached;
  logic lp_empty_flops;
  logic [$clog2(LP_TABLE+1)-1:0] lp_tlps;

  if (LP_RAM) begin : g_lp_ram
    localparam int unsigned COUNT_W = $clog2(LP_HALVES + 1);

    logic [COUNT_W-1:0] halves;
    logic [$bits(lp_tlps)-1:0] tlps;
    logic log_busy;
    logic half_room;
    logic tlp_room;
    logic msg_take;
    logic log_take;
    beat_t wr_half;
    beat_t [3:0] lp_heads;
    logic [3:0] lp_valid;
    logic [2:0] lp_held;
    logic lp_bypass_only;
    logic lp_room;
    count_t lp_eops_in;
    count_t lp_eops_out;

    assign half_room = halves < COUNT_W'(LP_HALVES);
    assign tlp_room = tlps < $bits(tlps)'(LP_TABLE);

    // merge at TLP boundaries
    assign lp_msg.ready = !log_busy && half_room && tlp_room;
    assign lp_log.ready = half_room && (log_busy || (tlp_room && !lp_msg.valid[0]));
    assign msg_take = lp_msg.valid[0] && lp_msg.ready;
    assign log_take = lp_log.valid[0] && lp_log.ready;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        log_busy <= 1'b0;
      end else if (log_take) begin
        log_busy <= !lp_log.eop[0];
      end
    end

    always_comb begin
      wr_half = '0;
      if (msg_take) begin
        wr_half.sop = 1'b1;
        wr_half.eop = 1'b1;
        wr_half.tracked = 1'b1;
        wr_half.bad = lp_msg.bad[0];
        wr_half.need = data_credits(lp_msg.payload_dw[0]);
        wr_half.dw_count = lp_msg.dw_count[0];
        wr_half.data = lp_msg.data[0];
      end else begin
        wr_half.sop = lp_log.sop[0];
        wr_half.eop = lp_log.eop[0];
        wr_half.bad = lp_log.eop[0] && lp_log.bad[0];
        wr_half.need = data_credits(lp_log.payload_dw[0]);
        wr_half.dw_count = lp_log.dw_count[0];
        wr_half.data = lp_log.data[0];
      end
    end

    assign lp_wr_sop = msg_take || (log_take && lp_log.sop[0]);

    nk_egress_half_q #(
        .WIDTH($bits(beat_t)),
        .DEPTH(LP_HALVES),
        .CTRL_LSB($bits(beat_t) - 4 - CR_DATA_W),
        .CTRL_W(4 + CR_DATA_W)
    ) u_lp (
        .clk(clk),
        .rst_n(rst_n),
        .push({1'b0, msg_take || log_take}),
        .push_data({wr_half, wr_half}),
        .pop_count(pop_count[Q_LP]),
        .head_valid(lp_valid),
        .head_data(lp_heads),
        .held(lp_held),
        .bypass_only(lp_bypass_only),
        .held_with_push_below_six(lp_room),
        /* verilator lint_off PINCONNECTEMPTY */
        // the half count below tells the same
        .empty()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        halves <= '0;
        tlps <= '0;
        lp_eops_in <= '0;
        lp_eops_out <= '0;
      end else begin
        halves <= halves + COUNT_W'(msg_take || log_take) - COUNT_W'(pop_count[Q_LP]);
        tlps <= tlps + $bits(tlps)'(lp_wr_sop) - $bits(tlps)'(start_count[Q_LP]);
        lp_eops_in <= lp_eops_in + count_t'(msg_take || (log_take && lp_log.eop[0]));
        lp_eops_out <= lp_eops_out + count_t'(eops_popped(NUM_QUEUES'(1 << Q_LP), lp_heads[1:0]));
      end
    end

    // LP starts one TLP per beat, and only once its last half is in
    assign head_valid[Q_LP] = lp_valid[1:0];
    assign head[Q_LP] = lp_heads[1:0];
    assign can_start[Q_LP] = half_q_start(
        lp_valid, lp_heads, lp_held, lp_bypass_only, lp_room, lp_eops_in - lp_eops_out
    );
    assign lp_full_tlp = lp_valid[0] && lp_heads[0].sop && lp_eops_in != lp_rd;
    assign lp_empty_flops = 1'b0;
    assign lp_tlps = $bits(lp_tlps)'(lp_eops_in - lp_rd);

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_tracked;
    assign unused_tracked = lp_log.tracked[0] ^ lp_msg.tracked[0] ^ lp_msg.sop[0] ^
        lp_msg.eop[0] ^ (^lp_log.pfx[0]) ^ (^lp_msg.pfx[0]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_lp_flops
    localparam int unsigned KEEP_W = HDR_W + 64;

    typedef struct packed {
      logic bad;
      logic [CR_DATA_W-1:0] need;
      logic [DW_CNT_W-1:0] dw_count;
      logic [KEEP_W-1:0] data;
    } msg_t;

    msg_t push_msg;
    msg_t head_msg;
    logic full;
    logic [$clog2(LP_MSG_ENTRIES+1)-1:0] count;
    beat_t msg_half;

    assign lp_msg.ready = !full;
    assign lp_log.ready = 1'b0;
    assign lp_wr_sop = lp_msg.valid[0] && !full;

    assign push_msg = '{
            bad: lp_msg.bad[0],
            need: data_credits(lp_msg.payload_dw[0]),
            dw_count: lp_msg.dw_count[0],
            data: lp_msg.data[0][KEEP_W-1:0]
        };

    nk_fifo #(
        .WIDTH($bits(msg_t)),
        .DEPTH(LP_MSG_ENTRIES)
    ) u_lp (
        .clk(clk),
        .rst_n(rst_n),
        .push(lp_wr_sop),
        .push_data(push_msg),
        .pop(pop_count[Q_LP] != '0),
        .head(head_msg),
        .empty(lp_empty_flops),
        .full(full),
        .count(count)
    );

    always_comb begin
      msg_half = '0;
      msg_half.sop = 1'b1;
      msg_half.eop = 1'b1;
      msg_half.tracked = 1'b1;
      msg_half.bad = head_msg.bad;
      msg_half.need = head_msg.need;
      msg_half.dw_count = head_msg.dw_count;
      msg_half.data[KEEP_W-1:0] = head_msg.data;
    end

    assign head_valid[Q_LP] = {1'b0, !lp_empty_flops};
    assign head[Q_LP] = {beat_t'('0), msg_half};
    assign can_start[Q_LP] = {2'b00, {2{!lp_empty_flops}}};
    assign lp_full_tlp = !lp_empty_flops;
    assign lp_tlps = $bits(lp_tlps)'(count);

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_log;
    assign unused_log = lp_log.valid[0] ^ lp_log.sop[0] ^ lp_log.eop[0] ^ (^lp_log.data[0]) ^
        (^lp_log.dw_count[0]) ^ (^lp_log.payload_dw[0]) ^ lp_log.bad[0] ^ lp_log.tracked[0] ^
        lp_msg.sop[0] ^ lp_msg.eop[0] ^ lp_msg.tracked[0] ^ (^lp_msg.data[0][DATA_W-1:KEEP_W]) ^
        (^lp_log.pfx[0]) ^ (^lp_msg.pfx[0]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */
  end

  nk_egress_wide_stamps #(
      .ENTRIES(LP_TABLE),
      .SOURCES(1)
  ) u_lp_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push({1'b0, lp_wr_sop}),
      .push_stamp('{'{fp_wr_next}, '{fp_wr_next}}),
      .pop_count(start_count[Q_LP]),
      .rd_count(fp_rd),
      .rd_step(start_count[Q_FP]),
      .head_reached(lp_reached)
  );

  assign head_pfx[Q_LP] = '0;
  assign eligible[Q_LP] = {1'b0, lp_full_tlp && lp_reached[0]};

  // NP, stamped with FP and LP; a head leaves only with a tag, at most one per beat
  np_entry_t [1:0] np_push;
  np_entry_t [3:0] np_heads;
  logic [3:0] np_valid;
  logic np_empty;
  logic [1:0] np_reached;
  beat_t np_beat;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      np_push[l] = '{
          pfx: np.pfx[l],
          orig_tag: np.orig_tag[l],
          orig_req_id: np.orig_req_id[l],
          hdr: np.hdr[l]
      };
    end
  end

  nk_egress_half_q #(
      .WIDTH($bits(np_entry_t)),
      .DEPTH(NP_DEPTH)
  ) u_np (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid),
      .push_data(np_push),
      .pop_count(pop_count[Q_NP]),
      .head_valid(np_valid),
      .head_data(np_heads),
      /* verilator lint_off PINCONNECTEMPTY */
      .held(),
      .bypass_only(),
      .held_with_push_below_six(),
      /* verilator lint_on PINCONNECTEMPTY */
      .empty(np_empty)
  );

  nk_egress_wide_stamps #(
      .ENTRIES(NP_DEPTH),
      .SOURCES(2)
  ) u_np_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid),
      .push_stamp('{'{lp_wr_next, fp_wr_lane[1]}, '{lp_wr_next, fp_wr_lane[0]}}),
      .pop_count(start_count[Q_NP]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start_count[Q_LP], start_count[Q_FP]}),
      .head_reached(np_reached)
  );

  // the forwarded read carries the tracker's tag, upper tag bits zero
  always_comb begin
    np_beat = '0;
    np_beat.sop = 1'b1;
    np_beat.eop = 1'b1;
    np_beat.dw_count = DW_CNT_W'(HDR_SLOT_DW);
    np_beat.data[HDR_W-1:0] = np_heads[0].hdr;
    np_beat.data[23] = 1'b0;
    np_beat.data[19] = 1'b0;
    np_beat.data[47:40] = tag.tag;
  end

  assign head_valid[Q_NP] = {1'b0, np_valid[0]};
  assign head[Q_NP] = {beat_t'('0), np_beat};
  assign head_pfx[Q_NP] = {pfx_t'('0), np_heads[0].pfx};
  assign can_start[Q_NP] = {2'b00, {2{np_valid[0]}}};
  assign eligible[Q_NP] = {1'b0, np_reached[0] && tag.avail};

  assign tag.take = started[Q_NP] && !drop_ok[Q_NP];
  assign tag.hdr = np_heads[0].hdr;
  assign tag.orig_req_id = np_heads[0].orig_req_id;
  assign tag.orig_tag = np_heads[0].orig_tag;

  // LC, stamped with FP, LP and FC
  short_tlp_t lc_push;
  short_tlp_t lc_head;
  logic lc_empty;
  logic lc_full;
  logic [1:0] lc_reached;
  logic [$clog2(LC_ENTRIES+1)-1:0] lc_count;

  assign lc_push  = '{data_dw: lc.data_dw, data: lc.data, hdr: lc.hdr};
  assign lc.ready = !lc_full;

  nk_fifo #(
      .WIDTH($bits(short_tlp_t)),
      .DEPTH(LC_ENTRIES)
  ) u_lc (
      .clk(clk),
      .rst_n(rst_n),
      .push(lc.valid && !lc_full),
      .push_data(lc_push),
      .pop(pop_count[Q_LC] != '0),
      .head(lc_head),
      .empty(lc_empty),
      .full(lc_full),
      .count(lc_count)
  );

  nk_egress_wide_stamps #(
      .ENTRIES(LC_ENTRIES),
      .SOURCES(3)
  ) u_lc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push({1'b0, lc.valid && !lc_full}),
      .push_stamp('{'{fc_wr_next, lp_wr_next, fp_wr_next}, '{fc_wr_next, lp_wr_next, fp_wr_next}}),
      .pop_count(start_count[Q_LC]),
      .rd_count({fc_rd, lp_rd, fp_rd}),
      .rd_step({start_count[Q_FC], start_count[Q_LP], start_count[Q_FP]}),
      .head_reached(lc_reached)
  );

  assign head_valid[Q_LC] = {1'b0, !lc_empty};
  assign head[Q_LC] = {beat_t'('0), short_beat(lc_head)};
  assign head_pfx[Q_LC] = '0;
  assign can_start[Q_LC] = {2'b00, {2{!lc_empty}}};
  assign eligible[Q_LC] = {1'b0, lc_reached[0]};

  // Containment flush, as in the x8 queues: what waits toward a contained side is dropped, a
  // read refused with UR toward its requester, except the completions and writes the bridge
  // makes for the side after containment began.
  logic contained_q;
  logic contain_start;
  logic [$bits(lc_count)-1:0] lc_drop_count;
  logic [$bits(lp_tlps)-1:0] lp_drop_count;
  logic lc_flush;
  logic lp_flush;

  assign contain_start = contained && !contained_q;
  assign lc_flush = contained && (lc_drop_count != '0 || contain_start || !link_up);
  assign lp_flush = contained && (lp_drop_count != '0 || contain_start);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      contained_q   <= 1'b0;
      lc_drop_count <= '0;
      lp_drop_count <= '0;
    end else begin
      contained_q <= contained;
      if (!contained) begin
        lc_drop_count <= '0;
      end else if (contain_start) begin
        lc_drop_count <= lc_count - $bits(lc_count)'(started[Q_LC]);
      end else if (started[Q_LC] && lc_drop_count != '0) begin
        lc_drop_count <= lc_drop_count - 1'b1;
      end
      if (!contained) begin
        lp_drop_count <= '0;
      end else if (contain_start) begin
        lp_drop_count <= lp_tlps - $bits(lp_tlps)'(started[Q_LP]);
      end else if (started[Q_LP] && lp_drop_count != '0) begin
        lp_drop_count <= lp_drop_count - 1'b1;
      end
    end
  end

  assign drop_ok[Q_FP] = contained;
  assign drop_ok[Q_LP] = lp_flush && lp_full_tlp;
  assign drop_ok[Q_NP] = peer_contained || (contained && refuse.ready);
  assign drop_ok[Q_FC] = contained;
  assign drop_ok[Q_LC] = lc_flush;

  // a refused read goes to the requester's local request unit
  assign refuse.valid = drop_started[Q_NP] && !peer_contained;
  assign refuse.hdr = np_heads[0].hdr;
  assign refuse.orig_req_id = np_heads[0].orig_req_id;
  assign refuse.orig_tag = np_heads[0].orig_tag;

  // Flushed queues are not eligible to send. Their heads still compete, to be dropped.
  logic [NUM_QUEUES-1:0][1:0] send_ok;
  logic [NUM_QUEUES-1:0] flush;

  assign flush[Q_FP] = contained;
  assign flush[Q_LP] = lp_flush;
  assign flush[Q_NP] = contained || peer_contained;
  assign flush[Q_FC] = contained;
  assign flush[Q_LC] = lc_flush;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) send_ok[q] = flush[q] ? 2'b00 : eligible[q];
  end

  nk_egress_wide_arb u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .head_valid(head_valid),
      .head(head),
      .head_pfx(head_pfx),
      .can_start(can_start),
      .eligible(send_ok),
      .drop_ok(drop_ok),
      .pop_count(pop_count),
      .start_count(start_count),
      .slot_start(slot_start),
      .slot_queue(slot_queue),
      .slot_position(slot_position),
      .slot_drop(slot_drop),
      .half_used(half_used),
      .half_queue(half_queue),
      .half_position(half_position),
      /* verilator lint_off PINCONNECTEMPTY */
      // the checker reads it in the arbiter
      .half_drop(),
      /* verilator lint_on PINCONNECTEMPTY */
      .dropping(dropping),
      .tx(tx)
  );

  // RX credits of the peer port, returned as forwarded TLPs leave, up to two per beat
  logic [1:0] fp_leaves;
  logic [1:0] fc_leaves;
  beat_t [1:0] left_half;
  logic [CR_DATA_W:0] p_left_data;
  logic [CR_DATA_W:0] cpl_left_data;
  logic [OWED_W-1:0] p_owed;
  logic [OWED_W-1:0] cpl_owed;
  logic [OWED_W-1:0] p_owed_sum;
  logic [OWED_W-1:0] cpl_owed_sum;
  logic [6:0] p_release;
  logic [6:0] cpl_release;
  logic p_over;
  logic cpl_over;
  logic [OWED_W-1:0] p_owed_rest;
  logic [OWED_W-1:0] cpl_owed_rest;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      left_half[h] = head[Q_FP][half_position[h]];
      fp_leaves[h] = half_used[h] && half_queue[h][Q_FP] && left_half[h].eop;
      fc_leaves[h] = half_used[h] && half_queue[h][Q_FC] && head[Q_FC][half_position[h]].eop;
    end
  end

  assign p_owed_sum = p_owed + OWED_W'(p_left_data);
  assign cpl_owed_sum = cpl_owed + OWED_W'(cpl_left_data);
  assign p_over = p_owed_sum > OWED_W'(REL_DATA_MAX);
  assign cpl_over = cpl_owed_sum > OWED_W'(REL_DATA_MAX);
  assign p_release = p_over ? 7'(REL_DATA_MAX) : p_owed_sum[6:0];
  assign cpl_release = cpl_over ? 7'(REL_DATA_MAX) : cpl_owed_sum[6:0];
  assign p_owed_rest = p_over ? p_owed_sum - OWED_W'(REL_DATA_MAX) : '0;
  assign cpl_owed_rest = cpl_over ? cpl_owed_sum - OWED_W'(REL_DATA_MAX) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_left_data <= '0;
      cpl_left_data <= '0;
      p_owed <= '0;
      cpl_owed <= '0;
      cr_rel <= CR_REL_NONE;
      trk_fp_left <= '0;
    end else begin
      p_left_data <= (fp_leaves[0] ? (CR_DATA_W + 1)'(left_half[0].need) : '0) +
          (fp_leaves[1] ? (CR_DATA_W + 1)'(left_half[1].need) : '0);
      cpl_left_data <=
          (fc_leaves[0] ? (CR_DATA_W + 1)'(head[Q_FC][half_position[0]].need) : '0) +
          (fc_leaves[1] ? (CR_DATA_W + 1)'(head[Q_FC][half_position[1]].need) : '0);
      p_owed <= p_owed_rest;
      cpl_owed <= cpl_owed_rest;
      cr_rel.p_hdr <= 2'(fp_leaves[0] && !left_half[0].tracked) +
          2'(fp_leaves[1] && !left_half[1].tracked);
      cr_rel.p_data <= p_release;
      cr_rel.np_hdr <= 2'(started[Q_NP]);
      cr_rel.np_data <= '0;
      cr_rel.cpl_hdr <= 2'(fc_leaves[0]) + 2'(fc_leaves[1]);
      cr_rel.cpl_data <= cpl_release;
      for (int h = 0; h < 2; h++) trk_fp_left[h] <= fp_leaves[h] && left_half[h].tracked;
    end
  end

  // Every forwarded write dropped and every read refused or dropped by the flush is reported
  // on the side it came from, one report per output half, low first.
  always_ff @(posedge clk) begin
    for (int h = 0; h < 2; h++) begin
      logic fp_drop;
      logic np_drop;
      pfx_t drop_pfx;
      fp_drop  = slot_start[h] && slot_drop[h] && slot_queue[h][Q_FP];
      np_drop  = slot_start[h] && slot_drop[h] && slot_queue[h][Q_NP];
      drop_pfx = np_drop ? np_heads[0].pfx : head_pfx[Q_FP][slot_position[h]];
      if (!rst_n) begin
        err[h] <= '{
            valid: 1'b0,
            etype: ERR_CONTAINED_DROP,
            side: PEER,
            hdr: '0,
            pfx_valid: 1'b0,
            pfx: '0
        };
      end else begin
        err[h].valid <= fp_drop || np_drop;
        err[h].etype <= ERR_CONTAINED_DROP;
        err[h].side <= PEER;
        err[h].hdr <= np_drop ? np_heads[0].hdr : head[Q_FP][slot_position[h]].data[HDR_W-1:0];
        err[h].pfx_valid <= (fp_drop || np_drop) && drop_pfx.present;
        err[h].pfx <= drop_pfx.present ? pfx_dword(drop_pfx) : '0;
      end
    end
  end

  // the bridge's own writes that the flush drops are counted instead, by kind
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lp_drop_log <= 1'b0;
      lp_drop_msg <= 1'b0;
    end else begin
      lp_drop_log <= drop_started[Q_LP] && !head[Q_LP][0].tracked;
      lp_drop_msg <= drop_started[Q_LP] && head[Q_LP][0].tracked;
    end
  end

  // Only the first entry of NP, LP and LC can start in a beat, and NP shows the arbiter only
  // its first header.
  /* verilator lint_off UNUSEDSIGNAL */
  /* slang lint_off unused-but-set-variable */
  logic unused_second;
  assign unused_second = lp_reached[1] ^ np_reached[1] ^ lc_reached[1] ^ (^np_heads[3:1]) ^
      (^np_valid[3:1]) ^ lp_empty_flops;
  /* slang lint_on unused-but-set-variable */
  /* verilator lint_on UNUSEDSIGNAL */

  // work left for the containment of this side, and of the peer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_busy <= 1'b0;
      peer_flush_busy <= 1'b0;
    end else begin
      flush_busy <= contained && (!fp_empty || !np_empty || !fc_empty || lp_drop_count != '0 ||
          lc_drop_count != '0 || (!link_up && !lc_empty) || dropping);
      peer_flush_busy <= peer_contained && !np_empty;
    end
  end

endmodule

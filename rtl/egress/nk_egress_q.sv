// Egress queues of one TX port: forwarded posted writes (FP), the bridge's own posted
// writes (LP), forwarded reads (NP), forwarded completions (FC) and the bridge's own
// completions (LC). FP and FC are cut-through RAM queues. Every NP, FC, LC and LP entry is
// stamped with the write counts of the queues it must not pass and becomes eligible when
// their read counts reach the stamps, so posted writes pass blocked reads and completions
// but nothing passes an older posted write. The arbiter sends the eligible heads that have
// credit to TX framing, and each forwarded TLP returns its RX credits to the peer port as
// it leaves. While a side is contained we flush, through the same arbiter, what waits toward
// it and the reads it made that wait here. In the x16 build (LANES = 2) FP, FC and LP hold
// beat halves, FP and FC take two halves and NP two headers per cycle, an entry from lane 1
// is stamped after a posted write from lane 0 of the same beat, and a TLP may start only when
// its later halves can follow back to back.
module nk_egress_q
  import nk_pkg::*;
  import nk_egress_pkg::*;
#(
    parameter side_e SIDE = SIDE_H,
    parameter bit LP_RAM = 1'b1,
    parameter int unsigned LANES = 1
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.dst fp,
    nk_npwr_if.dst np,
    nk_qwr_if.dst fc,
    nk_qwr_if.dst lp_log,
    input logic lp_log_request,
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

  localparam int unsigned CNT_W = $clog2(LANES + 1);
  localparam int unsigned HEADS = (LANES == 1) ? 1 : 2 * LANES;
  localparam int unsigned SLOT_W = $clog2(3 * LANES + 1);
  localparam int unsigned LEFT_W = CR_DATA_W + LANES - 1;
  localparam int unsigned OWED_W = CR_DATA_W + LANES;
  localparam int unsigned REL_DATA_MAX = 127;
  localparam int unsigned CTRL_LSB = $bits(beat_t) - 4 - CR_DATA_W;
  localparam int unsigned CTRL_W = 4 + CR_DATA_W;

  // The prefix sits beside the beat or header in the same RAM word. Both words still fit the
  // macro columns that the queues use without it, so the RAMs cost nothing more.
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
  logic [NUM_QUEUES-1:0][LANES-1:0] head_valid;
  beat_t [NUM_QUEUES-1:0][LANES-1:0] head;
  pfx_t [NUM_QUEUES-1:0][LANES-1:0] head_pfx;
  logic [NUM_QUEUES-1:0][LANES-1:0][LANES-1:0] can_start;
  logic [NUM_QUEUES-1:0][LANES-1:0] eligible;
  logic [NUM_QUEUES-1:0] flush;
  logic [NUM_QUEUES-1:0] drop_ok;
  logic [NUM_QUEUES-1:0] drop_ok_down;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] pop;
  logic [NUM_QUEUES-1:0][CNT_W-1:0] start;
  logic [LANES-1:0] slot_start;
  logic [LANES-1:0][NUM_QUEUES-1:0] slot_queue;
  logic [LANES-1:0] slot_position;
  logic [LANES-1:0] slot_drop;
  logic [LANES-1:0] half_used;
  logic [LANES-1:0][NUM_QUEUES-1:0] half_queue;
  logic [LANES-1:0] half_position;
  logic dropping;
  logic fp_empty;
  logic [$clog2(LP_TLPS+1)-1:0] lp_tlps;
  logic np_empty;
  logic fc_empty;

  // starts of each queue's TLPs this beat, and those that drop
  logic [NUM_QUEUES-1:0] started;
  logic [NUM_QUEUES-1:0] drop_start;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      started[q] = start[q] != '0;
      drop_start[q] = 1'b0;
      for (int h = 0; h < LANES; h++) begin
        drop_start[q] |= slot_start[h] && slot_queue[h][q] && slot_drop[h];
      end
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
  count_t [LANES-1:0] fp_wr_lane;
  count_t fp_wr_next;
  count_t fp_rd_next;
  count_t lp_wr_next;
  count_t lp_rd_next;
  count_t fc_wr_next;
  count_t fc_rd_next;
  logic [LANES-1:0] fp_sop;
  logic [LANES-1:0] fc_sop;
  logic lp_wr_sop;

  assign fp_sop = fp.valid & fp.sop;
  assign fc_sop = fc.valid & fc.sop;

  always_comb begin
    count_t fp_count;
    fp_count   = fp_wr;
    fc_wr_next = fc_wr;
    for (int l = 0; l < LANES; l++) begin
      fp_count += count_t'(fp_sop[l]);
      fp_wr_lane[l] = fp_count;
      fc_wr_next += count_t'(fc_sop[l]);
    end
  end

  assign fp_wr_next = fp_wr_lane[LANES-1];
  assign lp_wr_next = lp_wr + count_t'(lp_wr_sop);
  assign fp_rd_next = fp_rd + count_t'(start[Q_FP]);
  assign lp_rd_next = lp_rd + count_t'(start[Q_LP]);
  assign fc_rd_next = fc_rd + count_t'(start[Q_FC]);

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
      fp_rd <= fp_rd_next;
      lp_wr <= lp_wr_next;
      lp_rd <= lp_rd_next;
      fc_wr <= fc_wr_next;
      fc_rd <= fc_rd_next;
    end
  end

  // FP, with the prefix of each TLP on its first beat
  logic [LANES-1:0] fp_write;
  beat_t [LANES-1:0] fp_beat;
  fp_entry_t [LANES-1:0] fp_push;
  fp_entry_t [HEADS-1:0] fp_entry;
  beat_t [HEADS-1:0] fp_heads;
  logic [HEADS-1:0] fp_valid;
  logic [SLOT_W-1:0] fp_held;
  logic fp_bypass_only;
  logic fp_room;
  logic fp_eligible;

  nk_egress_trim #(
      .LANES(LANES)
  ) u_fp_trim (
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
      .beat(fp_beat)
  );

  assign fp.ready = 1'b1;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      fp_push[l] = '{pfx: fp.sop[l] ? fp.pfx[l] : '0, beat: fp_beat[l]};
    end
  end

  nk_egress_ram_q #(
      .WIDTH($bits(fp_entry_t)),
      .DEPTH(LANES * FP_BEATS),
      .LANES(LANES),
      .CTRL_LSB(CTRL_LSB),
      .CTRL_W(CTRL_W)
  ) u_fp (
      .clk(clk),
      .rst_n(rst_n),
      .push(fp_write),
      .push_data(fp_push),
      .pop(pop[Q_FP]),
      .head_valid(fp_valid),
      .head_data(fp_entry),
      .empty(fp_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored(),
      /* verilator lint_on PINCONNECTEMPTY */
      .held(fp_held),
      .bypass_only(fp_bypass_only),
      .room_after_push(fp_room)
  );

  always_comb begin
    for (int k = 0; k < HEADS; k++) fp_heads[k] = fp_entry[k].beat;
    for (int l = 0; l < LANES; l++) head_pfx[Q_FP][l] = fp_entry[l].pfx;
  end

  assign head_valid[Q_FP] = fp_valid[LANES-1:0];
  assign head[Q_FP] = fp_heads[LANES-1:0];
  assign fp_eligible = 1'b1;
  assign eligible[Q_FP] = {LANES{fp_eligible}};

  // FC, stamped with FP and LP
  logic [LANES-1:0] fc_write;
  beat_t [LANES-1:0] fc_beat;
  beat_t [HEADS-1:0] fc_heads;
  logic [HEADS-1:0] fc_valid;
  logic [SLOT_W-1:0] fc_held;
  logic fc_bypass_only;
  logic fc_room;
  logic [LANES-1:0] fc_reached;
  count_t [LANES-1:0][1:0] fc_stamp;

  nk_egress_trim #(
      .LANES(LANES)
  ) u_fc_trim (
      .clk(clk),
      .rst_n(rst_n),
      .valid(fc.valid),
      .sop(fc.sop),
      .eop(fc.eop),
      .data(fc.data),
      .dw_count(fc.dw_count),
      .payload_dw(fc.payload_dw),
      .bad(fc.bad),
      .tracked('0),
      .write(fc_write),
      .beat(fc_beat)
  );

  assign fc.ready = 1'b1;

  nk_egress_ram_q #(
      .WIDTH($bits(beat_t)),
      .DEPTH(LANES * FC_BEATS),
      .LANES(LANES),
      .CTRL_LSB(CTRL_LSB),
      .CTRL_W(CTRL_W)
  ) u_fc (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc_write),
      .push_data(fc_beat),
      .pop(pop[Q_FC]),
      .head_valid(fc_valid),
      .head_data(fc_heads),
      .empty(fc_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored(),
      /* verilator lint_on PINCONNECTEMPTY */
      .held(fc_held),
      .bypass_only(fc_bypass_only),
      .room_after_push(fc_room)
  );

  always_comb begin
    for (int l = 0; l < LANES; l++) fc_stamp[l] = {lp_wr_next, fp_wr_lane[l]};
  end

  nk_egress_stamps #(
      .ENTRIES(LANES * FC_TLPS),
      .SOURCES(2),
      .LANES  (LANES)
  ) u_fc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(fc_sop),
      .push_stamp(fc_stamp),
      .pop(start[Q_FC]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start[Q_LP], start[Q_FP]}),
      .head_reached(fc_reached)
  );

  assign head_valid[Q_FC] = fc_valid[LANES-1:0];
  assign head[Q_FC] = fc_heads[LANES-1:0];
  assign head_pfx[Q_FC] = '0;

  // The second FC TLP of a beat uses the second stamp entry only when the first is a TLP that
  // has not started; behind a TLP in progress the head TLP is at position 1.
  logic fc_first_open;

  assign fc_first_open = fc_valid[0] && !fc_heads[0].sop;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      eligible[Q_FC][l] = (LANES > 1 && fc_first_open) ? fc_reached[0] : fc_reached[l];
    end
  end

  // LP, stamped with FP
  logic lp_complete;
  logic [LANES-1:0] lp_reached;

  nk_egress_lp #(
      .LP_RAM(LP_RAM),
      .LANES (LANES)
  ) u_lp (
      .clk(clk),
      .rst_n(rst_n),
      .lp_log(lp_log),
      .log_request(lp_log_request),
      .lp_msg(lp_msg),
      .pop(pop[Q_LP]),
      .head_valid(head_valid[Q_LP]),
      .head(head[Q_LP]),
      .can_start(can_start[Q_LP]),
      .head_complete(lp_complete),
      .wr_sop(lp_wr_sop),
      .complete_tlps(lp_tlps)
  );

  nk_egress_stamps #(
      .ENTRIES(LP_TLPS),
      .SOURCES(1),
      .LANES  (LANES)
  ) u_lp_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(LANES'(lp_wr_sop)),
      .push_stamp({LANES{fp_wr_next}}),
      .pop(start[Q_LP]),
      .rd_count(fp_rd),
      .rd_step(start[Q_FP]),
      .head_reached(lp_reached)
  );

  assign head_pfx[Q_LP] = '0;
  assign eligible[Q_LP] = LANES'(lp_complete && lp_reached[0]);

  // NP, stamped with FP and LP; a head leaves only with a tag, at most one per beat
  np_entry_t [LANES-1:0] np_push;
  np_entry_t [HEADS-1:0] np_heads;
  logic [HEADS-1:0] np_valid;
  logic [LANES-1:0] np_reached;
  count_t [LANES-1:0][1:0] np_stamp;
  beat_t np_beat;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      np_push[l] = '{
          pfx: np.pfx[l],
          orig_tag: np.orig_tag[l],
          orig_req_id: np.orig_req_id[l],
          hdr: np.hdr[l]
      };
      np_stamp[l] = {lp_wr_next, fp_wr_lane[l]};
    end
  end

  nk_egress_ram_q #(
      .WIDTH($bits(np_entry_t)),
      .DEPTH(LANES * NP_ENTRIES),
      .LANES(LANES)
  ) u_np (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid),
      .push_data(np_push),
      .pop(pop[Q_NP]),
      .head_valid(np_valid),
      .head_data(np_heads),
      .empty(np_empty),
      /* verilator lint_off PINCONNECTEMPTY */
      .stored(),
      .held(),
      .bypass_only(),
      .room_after_push()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  nk_egress_stamps #(
      .ENTRIES(LANES * NP_ENTRIES),
      .SOURCES(2),
      .LANES  (LANES)
  ) u_np_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(np.valid),
      .push_stamp(np_stamp),
      .pop(start[Q_NP]),
      .rd_count({lp_rd, fp_rd}),
      .rd_step({start[Q_LP], start[Q_FP]}),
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

  assign head_valid[Q_NP] = LANES'(np_valid[0]);
  assign head[Q_NP] = (LANES * $bits(beat_t))'(np_beat);
  assign head_pfx[Q_NP] = (LANES * $bits(pfx_t))'(np_heads[0].pfx);
  assign eligible[Q_NP] = LANES'(np_reached[0] && tag.avail);

  assign tag.take = started[Q_NP] && !drop_ok[Q_NP];
  assign tag.hdr = np_heads[0].hdr;
  assign tag.orig_req_id = np_heads[0].orig_req_id;
  assign tag.orig_tag = np_heads[0].orig_tag;

  // LC, stamped with FP, LP and FC
  short_tlp_t lc_push;
  short_tlp_t lc_head;
  logic lc_empty;
  logic lc_full;
  logic [LANES-1:0] lc_reached;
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
      .pop(pop[Q_LC] != '0),
      .head(lc_head),
      .empty(lc_empty),
      .full(lc_full),
      .count(lc_count)
  );

  nk_egress_stamps #(
      .ENTRIES(LC_ENTRIES),
      .SOURCES(3),
      .LANES  (LANES)
  ) u_lc_stamps (
      .clk(clk),
      .rst_n(rst_n),
      .push(LANES'(lc.valid && !lc_full)),
      .push_stamp({LANES{fc_wr_next, lp_wr_next, fp_wr_next}}),
      .pop(start[Q_LC]),
      .rd_count({fc_rd, lp_rd, fp_rd}),
      .rd_step({start[Q_FC], start[Q_LP], start[Q_FP]}),
      .head_reached(lc_reached)
  );

  assign head_valid[Q_LC] = LANES'(!lc_empty);
  assign head[Q_LC] = (LANES * $bits(beat_t))'(short_beat(lc_head));
  assign head_pfx[Q_LC] = '0;
  assign eligible[Q_LC] = LANES'(lc_reached[0]);

  // Start test of the two-lane queues. NP, LC and flop LP show one TLP at position 0, which
  // can start in either half.
  if (LANES == 1) begin : g_one_start
    assign can_start[Q_FP] = '1;
    assign can_start[Q_FC] = '1;
    assign can_start[Q_NP] = '1;
    assign can_start[Q_LC] = '1;

    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_start;
    assign unused_start = (^fp_held) ^ fp_bypass_only ^ fp_room ^ (^fc_held) ^ fc_bypass_only ^
        fc_room ^ fc_first_open;
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */

  end else begin : g_two_starts
    // eop halves written and popped, for the whole-TLP test
    count_t fp_eops_in;
    count_t fp_eops_out;
    count_t fc_eops_in;
    count_t fc_eops_out;
    logic [CNT_W-1:0] fp_eops_write;
    logic [CNT_W-1:0] fc_eops_write;

    always_comb begin
      fp_eops_write = '0;
      fc_eops_write = '0;
      for (int k = 0; k < LANES; k++) begin
        fp_eops_write += CNT_W'(fp_write[k] && fp_beat[k].eop);
        fc_eops_write += CNT_W'(fc_write[k] && fc_beat[k].eop);
      end
    end

    // the popped count after each possible pop, which the late pop only selects
    count_t [LANES:0] fp_eops_after;
    count_t [LANES:0] fc_eops_after;

    always_comb begin
      count_t fp_count;
      count_t fc_count;
      fp_count = fp_eops_out;
      fc_count = fc_eops_out;
      for (int k = 0; k <= LANES; k++) begin
        fp_eops_after[k] = fp_count;
        fc_eops_after[k] = fc_count;
        if (k < LANES) begin
          fp_count += count_t'(fp_heads[k].eop);
          fc_count += count_t'(fc_heads[k].eop);
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        fp_eops_in  <= '0;
        fp_eops_out <= '0;
        fc_eops_in  <= '0;
        fc_eops_out <= '0;
      end else begin
        fp_eops_in  <= fp_eops_in + count_t'(fp_eops_write);
        fp_eops_out <= fp_eops_after[pop[Q_FP]];
        fc_eops_in  <= fc_eops_in + count_t'(fc_eops_write);
        fc_eops_out <= fc_eops_after[pop[Q_FC]];
      end
    end

    assign can_start[Q_FP] = half_q_start(
        fp_valid, fp_heads, fp_held, fp_bypass_only, fp_room, fp_eops_in - fp_eops_out
    );
    assign can_start[Q_FC] = half_q_start(
        fc_valid, fc_heads, fc_held, fc_bypass_only, fc_room, fc_eops_in - fc_eops_out
    );
    assign can_start[Q_NP] = {{LANES{1'b0}}, {LANES{np_valid[0]}}};
    assign can_start[Q_LC] = {{LANES{1'b0}}, {LANES{!lc_empty}}};

    // Only the first entry of NP, LP and LC can start in a beat, and NP shows the arbiter only
    // its first header.
    /* verilator lint_off UNUSEDSIGNAL */
    /* slang lint_off unused-but-set-variable */
    logic unused_second;
    assign unused_second = (^lp_reached[LANES-1:1]) ^ (^np_reached[LANES-1:1]) ^
        (^lc_reached[LANES-1:1]) ^ (^np_heads[HEADS-1:1]) ^ (^np_valid[HEADS-1:1]);
    /* slang lint_on unused-but-set-variable */
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // Containment flush. Everything toward a contained side is dropped, a read being refused
  // with UR toward its requester, except what the bridge makes for the side after
  // containment began: LC keeps those completions while the link is up, because the side's
  // own register reads are still answered, and LP keeps those writes, because they carry the
  // side's containment and error interrupts.
  // Reads of a contained peer are dropped without an answer. Nothing toward the side can be
  // sent while it is contained, but a TLP already granted goes out whole.
  logic contained_q;
  logic contain_start;
  logic [$bits(lc_count)-1:0] lc_drop_count;
  logic [$bits(lp_tlps)-1:0] lp_drop_count;
  logic lc_flush;
  logic lp_flush;

  assign contain_start = contained && !contained_q;
  assign lc_flush = contained && (lc_drop_count != '0 || contain_start);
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

  // LC's flush and drop flag as above with the link up. With the link down the arbiter takes
  // drop_ok_down, where LC drops while the side is contained, so link_up enters only there.
  assign flush[Q_FP] = contained;
  assign flush[Q_LP] = lp_flush;
  assign flush[Q_NP] = contained || peer_contained;
  assign flush[Q_FC] = contained;
  assign flush[Q_LC] = lc_flush;

  assign drop_ok[Q_FP] = contained;
  assign drop_ok[Q_LP] = lp_flush && lp_complete;
  assign drop_ok[Q_NP] = peer_contained || (contained && refuse.ready);
  assign drop_ok[Q_FC] = contained;
  assign drop_ok[Q_LC] = lc_flush;

  always_comb begin
    drop_ok_down = drop_ok;
    drop_ok_down[Q_LC] = contained;
  end

  // a refused read goes to the requester's local request unit
  assign refuse.valid = drop_start[Q_NP] && !peer_contained;
  assign refuse.hdr = np_heads[0].hdr;
  assign refuse.orig_req_id = np_heads[0].orig_req_id;
  assign refuse.orig_tag = np_heads[0].orig_tag;

  // Flushed queues are not eligible to send. Their heads still compete, to be dropped.
  logic [NUM_QUEUES-1:0][LANES-1:0] send_ok;

  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) send_ok[q] = flush[q] ? '0 : eligible[q];
  end

  // arbitration and output register
  nk_egress_arb #(
      .LANES(LANES)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .link_up(link_up),
      .head_valid(head_valid),
      .head(head),
      .head_pfx(head_pfx),
      .can_start(can_start),
      .eligible(send_ok),
      .drop_ok(drop_ok),
      .drop_ok_down(drop_ok_down),
      .pop(pop),
      .start(start),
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

  // RX credits of the peer port, returned as forwarded TLPs leave
  logic [LANES-1:0] fp_leaves;
  logic [LANES-1:0] fc_leaves;
  beat_t [LANES-1:0] fp_left_head;
  beat_t [LANES-1:0] fc_left_head;
  logic [LANES-1:0][CR_DATA_W-1:0] p_left_need;
  logic [LANES-1:0][CR_DATA_W-1:0] cpl_left_need;
  logic [LEFT_W-1:0] p_left_data;
  logic [LEFT_W-1:0] cpl_left_data;
  logic [OWED_W-1:0] p_owed;
  logic [OWED_W-1:0] cpl_owed;
  logic [OWED_W-1:0] p_owed_sum;
  logic [OWED_W-1:0] cpl_owed_sum;
  logic [6:0] p_release;
  logic [6:0] cpl_release;
  logic [1:0] p_hdr_left;
  logic [1:0] cpl_hdr_left;

  always_comb begin
    p_hdr_left   = '0;
    cpl_hdr_left = '0;
    for (int h = 0; h < LANES; h++) begin
      fp_left_head[h] = head[Q_FP][half_position[h]];
      fc_left_head[h] = head[Q_FC][half_position[h]];
      fp_leaves[h] = half_used[h] && half_queue[h][Q_FP] && fp_left_head[h].eop;
      fc_leaves[h] = half_used[h] && half_queue[h][Q_FC] && fc_left_head[h].eop;
      p_hdr_left += 2'(fp_leaves[h] && !fp_left_head[h].tracked);
      cpl_hdr_left += 2'(fc_leaves[h]);
    end
  end

  // Data credits are summed a cycle later, off the grant path, and beyond what one cycle
  // carries they follow in later cycles. What stays owed is the sum less the most one cycle
  // carries, or nothing, so that subtraction runs beside the compare and not after it. With two
  // lanes each half's credits are registered apart and added there too, because the adder
  // behind the grant was the x16 build's slowest path.
  logic p_over;
  logic cpl_over;
  logic [OWED_W-1:0] p_owed_rest;
  logic [OWED_W-1:0] cpl_owed_rest;

  always_comb begin
    p_left_data   = '0;
    cpl_left_data = '0;
    for (int h = 0; h < LANES; h++) begin
      p_left_data += LEFT_W'(p_left_need[h]);
      cpl_left_data += LEFT_W'(cpl_left_need[h]);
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
      p_left_need <= '0;
      cpl_left_need <= '0;
      p_owed <= '0;
      cpl_owed <= '0;
      cr_rel <= CR_REL_NONE;
      trk_fp_left <= '0;
    end else begin
      for (int h = 0; h < LANES; h++) begin
        p_left_need[h]   <= fp_leaves[h] ? fp_left_head[h].need : '0;
        cpl_left_need[h] <= fc_leaves[h] ? fc_left_head[h].need : '0;
      end
      p_owed <= p_owed_rest;
      cpl_owed <= cpl_owed_rest;
      cr_rel.p_hdr <= p_hdr_left;
      cr_rel.p_data <= p_release;
      cr_rel.np_hdr <= 2'(started[Q_NP]);
      cr_rel.np_data <= '0;
      cr_rel.cpl_hdr <= cpl_hdr_left;
      cr_rel.cpl_data <= cpl_release;
      for (int h = 0; h < LANES; h++) trk_fp_left[h] <= fp_leaves[h] && fp_left_head[h].tracked;
    end
  end

  // Every forwarded posted write dropped and every read refused or dropped by the flush is
  // reported on the side it came from, with the prefix it was to be sent with, one report per
  // output half, low first. The bridge's own writes are not, because a report raises an error
  // interrupt, whose message toward a contained side would be dropped and reported again.
  // Completions are dropped silently.
  always_ff @(posedge clk) begin
    for (int h = 0; h < LANES; h++) begin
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

  // The bridge's own writes that the flush drops are counted instead, by kind.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lp_drop_log <= 1'b0;
      lp_drop_msg <= 1'b0;
    end else begin
      lp_drop_log <= drop_start[Q_LP] && !head[Q_LP][0].tracked;
      lp_drop_msg <= drop_start[Q_LP] && head[Q_LP][0].tracked;
    end
  end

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

// Assertions for the non-posted tracker
module nk_np_tracker_chk
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    parameter  int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // NP queue handshake
    input logic tag_avail,
    input logic tag_take,
    input logic [IDX_W-1:0] tag_offer,

    // free list
    input logic init_active,
    input logic free_push,
    input logic [IDX_W-1:0] free_push_tag,
    input logic free_full,
    input logic take_valid_q,
    input logic [IDX_W-1:0] take_tag_q,
    input logic alloc_valid,
    input logic [IDX_W-1:0] alloc_tag,
    input logic release_q,
    input logic [IDX_W-1:0] release_tag_q,
    input logic release_second_q,
    input logic [IDX_W-1:0] release_second_tag_q,

    // tag flags
    input logic [TAGS-1:0] live,
    input logic [TAGS-1:0] busy,
    input logic [TAGS-1:0] quar,
    input logic [IDX_W:0] live_count,
    input logic expire_valid,
    input logic [IDX_W-1:0] expire_tag,
    input logic unquar_valid,
    input logic [IDX_W-1:0] unquar_tag,

    // round-robin picks
    input logic [TAGS-1:0] expire_due,
    input logic [TAGS-1:0] quar_done,
    input logic expire_hold,
    input logic expire_cand_valid,
    input logic [IDX_W-1:0] expire_cand,
    input logic [TAGS-1:0] expire_cand_bit,
    input logic unquar_cand_valid,
    input logic [IDX_W-1:0] unquar_cand,
    input logic [TAGS-1:0] unquar_cand_bit,

    // completion halves in and the match stage
    input logic [LANES-1:0] in_valid,
    input logic [LANES-1:0] in_sop,
    input logic [LANES-1:0] in_eop,
    input logic [LANES-1:0] head_beat,
    input logic [LANES-1:0][IDX_W-1:0] head_tag,
    input logic [LANES-1:0] is_fwd,
    input logic [LANES-1:0] lane_live,
    input logic [LANES-1:0][IDX_W-1:0] state_tag,
    input logic [LANES-1:0] release_valid,
    input logic [LANES-1:0] commit_valid,
    input progress_t [LANES-1:0] commit_progress,
    input logic [LANES-1:0] busy_clear,

    // outputs
    input logic [LANES-1:0] fc_valid,
    input logic [LANES-1:0] fc_sop,
    input logic [LANES-1:0] fc_eop,
    input logic [LANES-1:0][DATA_W-1:0] fc_data,
    input logic tmo_valid,
    input logic tmo_ready,
    input logic [15:0] tmo_req_id,
    input logic [PCIE_TAG_W-1:0] tmo_tag,
    input logic [12:0] tmo_byte_count,
    input logic retire_valid,
    input logic tmo_full,
    input logic tmo_room,
    input err_event_t [LANES-1:0] err,
    input logic tmo_err_valid,
    input err_type_e tmo_err_type,
    input logic [8:0] cr_data_backlog,

    // containment
    input logic quiet,
    input logic force_expire,
    input logic [TAGS-1:0] aged_out
);

  // shadow of free-list membership
  logic [TAGS-1:0] in_free;
  logic [TAGS-1:0] allocating;
  logic [TAGS-1:0] one_state;
  logic [TAGS-1:0] at_most_one;
  logic [TAGS-1:0] second_release;

  // the high half's release, pushed beside the low half's
  if (LANES > 1) begin : g_second_release
    always_comb begin
      second_release = '0;
      if (release_second_q) second_release[release_second_tag_q] = 1'b1;
    end
  end else begin : g_one_release
    assign second_release = '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_free <= '0;
    end else begin
      logic [TAGS-1:0] next;
      next = in_free;
      if (tag_take) next[tag_offer] = 1'b0;
      if (free_push) next[free_push_tag] = 1'b1;
      next = next | second_release;
      if (unquar_valid) next[unquar_tag] = 1'b1;
      in_free <= next;
    end
  end

  always_comb begin
    allocating = second_release;
    if (take_valid_q) allocating[take_tag_q] = 1'b1;
    if (alloc_valid) allocating[alloc_tag] = 1'b1;
    if (release_q) allocating[release_tag_q] = 1'b1;
    for (int i = 0; i < TAGS; i++) begin
      int unsigned states;
      states = 32'(in_free[i]) + 32'(allocating[i]) + 32'(live[i]) + 32'(quar[i]);
      one_state[i] = states == 1;
      at_most_one[i] = states <= 1;
    end
  end

  // tag states
  a_take_when_avail :
  assert property (@(posedge clk) disable iff (!rst_n) tag_take |-> tag_avail);

  a_offer_is_free :
  assert property (@(posedge clk) disable iff (!rst_n) tag_avail |-> in_free[tag_offer]);

  a_one_state :
  assert property (@(posedge clk) disable iff (!rst_n) !init_active |-> one_state == '1);

  a_one_state_init :
  assert property (@(posedge clk) disable iff (!rst_n) at_most_one == '1);

  a_push_new :
  assert property (@(posedge clk) disable iff (!rst_n) free_push |-> !in_free[free_push_tag]);

  a_second_push_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_second_q |-> free_push && !in_free[release_second_tag_q] &&
      release_second_tag_q != free_push_tag);

  a_free_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (free_push || release_second_q || unquar_valid) |-> !free_full);

  a_unquar_new :
  assert property (@(posedge clk) disable iff (!rst_n)
      unquar_valid |-> !in_free[unquar_tag] && !(free_push && free_push_tag == unquar_tag) &&
      !(release_second_q && release_second_tag_q == unquar_tag));

  a_busy_live :
  assert property (@(posedge clk) disable iff (!rst_n) (busy & ~live) == '0);

  a_live_count :
  assert property (@(posedge clk) disable iff (!rst_n) live_count == ($countones(live)));

  a_expire_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_valid |-> live[expire_tag] && !busy[expire_tag]);

  // an expiry has its age or a containment behind it, and a quiet one sends nothing
  a_expire_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_valid |-> aged_out[expire_tag] || force_expire);

  a_quiet_no_answer :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid && quiet |=> !retire_valid);

  a_answer_not_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) expire_valid && !quiet |=> retire_valid);

  a_unquar_quar :
  assert property (@(posedge clk) disable iff (!rst_n) unquar_valid |-> quar[unquar_tag]);

  // round-robin picks: one-hot words match their index, a held candidate stays
  a_expire_cand_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      expire_cand_bit == (expire_cand_valid ? TAGS'(1) << expire_cand : '0));

  a_unquar_cand_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      unquar_cand_bit == (unquar_cand_valid ? TAGS'(1) << unquar_cand : '0));

  a_hold_keeps_cand :
  assert property (@(posedge clk) disable iff (!rst_n) expire_hold |=> expire_cand_valid && $stable(
      expire_cand
  ));

  // A tag that qualifies in every cycle is served within TAGS cycles, not counting the cycles
  // in which the expiry candidate is held back.
  localparam int unsigned TURN_W = IDX_W + 2;

  logic [TAGS-1:0] expire_ready;
  logic [TAGS-1:0] release_ready;
  logic [TAGS-1:0][TURN_W-1:0] expire_wait;
  logic [TAGS-1:0][TURN_W-1:0] release_wait;
  logic [TAGS-1:0] expire_in_turn;
  logic [TAGS-1:0] release_in_turn;

  assign expire_ready  = live & ~busy & expire_due;
  assign release_ready = quar & quar_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expire_wait  <= '0;
      release_wait <= '0;
    end else begin
      for (int i = 0; i < TAGS; i++) begin
        if (!expire_ready[i] || (expire_valid && expire_tag == IDX_W'(i))) begin
          expire_wait[i] <= '0;
        end else if (!expire_hold && expire_wait[i] != '1) begin
          expire_wait[i] <= expire_wait[i] + 1'b1;
        end
        if (!release_ready[i] || (unquar_valid && unquar_tag == IDX_W'(i))) begin
          release_wait[i] <= '0;
        end else if (release_wait[i] != '1) begin
          release_wait[i] <= release_wait[i] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int i = 0; i < TAGS; i++) begin
      expire_in_turn[i]  = 32'(expire_wait[i]) <= TAGS;
      release_in_turn[i] = 32'(release_wait[i]) <= TAGS;
    end
  end

  a_expiry_turn :
  assert property (@(posedge clk) disable iff (!rst_n) expire_in_turn == '1);

  a_release_turn :
  assert property (@(posedge clk) disable iff (!rst_n) release_in_turn == '1);

  // Match stage, lane by lane. A new header follows the last beat of the completion before
  // it, which may end in the lower half of the same beat, so its tag is busy only then.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic low_ends_tag;

    if (lane == 0) begin : g_low
      assign low_ends_tag = 1'b0;
    end else begin : g_high
      assign low_ends_tag = busy_clear[lane-1] && state_tag[lane-1] == head_tag[lane];
    end

    a_head_not_busy :
    assert property (@(posedge clk) disable iff (!rst_n)
        head_beat[lane] |-> !busy[head_tag[lane]] || low_ends_tag);

    a_fwd_live :
    assert property (@(posedge clk) disable iff (!rst_n) is_fwd[lane] |-> lane_live[lane]);

    a_one_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(release_valid[lane] && commit_valid[lane]));

    // a tag is released or advanced only while it is live, and never at its expiry
    a_end_live :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[lane] || commit_valid[lane] |-> live[state_tag[lane]] &&
        !(expire_valid && expire_tag == state_tag[lane]));
  end

  // Two lanes in one beat: a tag is released at most once, nothing follows its release in
  // the high half, and two advances of one tag go on from each other.
  if (LANES > 1) begin : g_two_lanes
    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[0] && (release_valid[1] || commit_valid[1]) |->
        state_tag[0] != state_tag[1]);

    a_commits_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        commit_valid[0] && commit_valid[1] && state_tag[0] == state_tag[1] |->
        commit_progress[1].byte_count < commit_progress[0].byte_count);

    // RX framing sends the halves of a TLP back to back, low then high
    a_halves_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[0] && !in_eop[0] |-> in_valid[1] && !in_sop[1]);

    a_halves_wrap :
    assert property (@(posedge clk) disable iff (!rst_n)
        in_valid[1] && !in_eop[1] |=> in_valid[0] && !in_sop[0]);
  end

  // FC framing, across lanes: a completion that starts in the high half goes on in the low
  // half of the next beat
  logic fc_open;
  logic fc_open_after;
  logic [LANES-1:0] fc_open_before;

  always_comb begin
    fc_open_after = fc_open;
    for (int lane = 0; lane < LANES; lane++) begin
      fc_open_before[lane] = fc_open_after;
      if (fc_valid[lane]) fc_open_after = !fc_eop[lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fc_open <= 1'b0;
    end else begin
      fc_open <= fc_open_after;
    end
  end

  for (genvar lane = 0; lane < LANES; lane++) begin : g_fc
    a_fc_sop :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_valid[lane] |-> fc_sop[lane] == !fc_open_before[lane]);

    a_fc_header_clean :
    assert property (@(posedge clk) disable iff (!rst_n)
        fc_valid[lane] && fc_sop[lane] |-> !fc_data[lane][15] && fc_data[lane][127:96] == '0);

    a_match_err_type :
    assert property (@(posedge clk) disable iff (!rst_n)
        err[lane].valid |-> err[lane].etype != ERR_CPL_TIMEOUT);
  end

  // timeout requests
  a_tmo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |-> !tmo_full);

  a_tmo_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmo_valid && !tmo_ready |=> tmo_valid && $stable(
      tmo_req_id
  ) && $stable(
      tmo_tag
  ) && $stable(
      tmo_byte_count
  ));

  // Error events. Timeouts leave on their own output two cycles after the expiry, and only
  // a full timeout queue holds an expiry back.
  a_tmo_err_type :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmo_err_valid |-> tmo_err_type == ERR_CPL_TIMEOUT);

  a_tmo_err_follows_retire :
  assert property (@(posedge clk) disable iff (!rst_n) retire_valid |=> tmo_err_valid);

  a_tmo_err_has_retire :
  assert property (@(posedge clk) disable iff (!rst_n) tmo_err_valid |-> $past(retire_valid));

  a_hold_only_for_queue :
  assert property (@(posedge clk) disable iff (!rst_n) expire_hold |-> !tmo_room);

  // Containment retire bound. The n tags live or allocating when a containment begins in
  // cycle C are retired by C + n + h + 2, h counting the cycles in which an expiry is held
  // back or a completion to a live tag is between its beats. The egress queues take no tag
  // while a side is contained, and a take that the unit testbench makes then adds four.
  logic force_q;
  logic retire_open;
  logic [IDX_W+2:0] retire_budget;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      force_q <= 1'b0;
      retire_open <= 1'b0;
      retire_budget <= '0;
    end else begin
      force_q <= force_expire;
      if (force_expire && !force_q) begin
        retire_open <= 1'b1;
        retire_budget <= (IDX_W + 3)'(live_count) + (IDX_W + 3)'(take_valid_q) +
            (IDX_W + 3)'(alloc_valid) + (IDX_W + 3)'(2);
      end else if (!force_expire) begin
        retire_open <= 1'b0;
      end else if (tag_take) begin
        retire_budget <= retire_budget + (IDX_W + 3)'(4) -
            (IDX_W + 3)'(!expire_hold && (live & busy) == '0 && retire_budget != '0);
      end else if (!expire_hold && (live & busy) == '0 && retire_budget != '0) begin
        retire_budget <= retire_budget - 1'b1;
      end
    end
  end

  a_contain_retire_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_open && force_expire && retire_budget == '0 |->
      live_count == '0 && !alloc_valid && !take_valid_q);

  // credits

  a_backlog_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cr_data_backlog <= 9'd384);

endmodule

bind nk_np_tracker nk_np_tracker_chk #(
    .TAGS (TAGS),
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .tag_avail(tag.avail),
    .tag_take(tag.take),
    .tag_offer(tag_offer),
    .init_active(u_alloc.init_active),
    .free_push(u_alloc.free_push),
    .free_push_tag(u_alloc.free_push_tag),
    .free_full(u_alloc.free_full),
    .take_valid_q(u_alloc.take_valid_q),
    .take_tag_q(u_alloc.take_tag_q),
    .alloc_valid(alloc_valid),
    .alloc_tag(alloc_tag),
    .release_q(u_alloc.release_q),
    .release_tag_q(u_alloc.release_tag_q),
    .release_second_q(u_alloc.release_second_q),
    .release_second_tag_q(u_alloc.release_second_tag_q),
    .live(u_state.live),
    .busy(u_state.busy),
    .quar(u_state.quar),
    .live_count(live_count),
    .expire_valid(expire_valid),
    .expire_tag(expire_tag),
    .unquar_valid(unquar_valid),
    .unquar_tag(unquar_tag),
    .expire_due(u_state.expire_due),
    .quar_done(u_state.quar_done),
    .expire_hold(u_state.expire_hold),
    .expire_cand_valid(u_state.expire_cand_valid),
    .expire_cand(u_state.expire_cand),
    .expire_cand_bit(u_state.expire_cand_bit),
    .unquar_cand_valid(u_state.unquar_cand_valid),
    .unquar_cand(u_state.unquar_cand),
    .unquar_cand_bit(u_state.unquar_cand_bit),
    .in_valid(cpl_ing.valid),
    .in_sop(cpl_ing.sop),
    .in_eop(cpl_ing.eop),
    .head_beat(u_match.head_beat),
    .head_tag(head_tag),
    .is_fwd(u_match.is_fwd),
    .lane_live(u_match.lane_live),
    .state_tag(state_tag),
    .release_valid(release_valid),
    .commit_valid(commit_valid),
    .commit_progress(commit_progress),
    .busy_clear(busy_clear),
    .fc_valid(fc.valid),
    .fc_sop(fc.sop),
    .fc_eop(fc.eop),
    .fc_data(fc.data),
    .tmo_valid(tmo.valid),
    .tmo_ready(tmo.ready),
    .tmo_req_id(tmo.req_id),
    .tmo_tag(tmo.tag),
    .tmo_byte_count(tmo.byte_count),
    .retire_valid(retire_valid),
    .tmo_full(tmo_full),
    .tmo_room(tmo_room),
    .err(err),
    .tmo_err_valid(tmo_err.valid),
    .tmo_err_type(tmo_err.etype),
    .cr_data_backlog(cr_data_backlog),
    .quiet(contained[REQ_SIDE]),
    .force_expire(contained != '0),
    .aged_out(u_state.aged_out)
);

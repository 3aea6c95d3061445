// Simulation twins of the non-posted tracker proofs
module nk_np_tracker_formal_chk
  import nk_pkg::*;
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
    parameter  int unsigned LANES = 1,
    localparam int unsigned IDX_W = $clog2(TAGS)
) (
    input logic clk,
    input logic rst_n,

    // free list
    input logic init_active,
    input logic [IDX_W-1:0] init_tag,
    input logic [IDX_W-1:0] free_rd_ptr,
    input logic [IDX_W-1:0] free_wr_ptr,
    input logic [IDX_W:0] free_count,
    input logic free_push,
    input logic [IDX_W-1:0] free_push_tag,
    input logic tag_take,
    input logic [IDX_W-1:0] tag_offer,
    input logic take_valid_q,
    input logic alloc_valid,
    input logic release_q,
    input logic release_second_q,
    input logic [IDX_W-1:0] release_second_tag_q,

    // tag flags
    input logic [TAGS-1:0] live,
    input logic [TAGS-1:0] busy,
    input logic [TAGS-1:0] quar,
    input logic [LANES-1:0] release_valid,
    input logic [LANES-1:0][IDX_W-1:0] state_tag,
    input logic expire_valid,
    input logic [IDX_W-1:0] expire_tag,
    input logic unquar_valid,
    input logic [IDX_W-1:0] unquar_tag,

    /* slang lint_off unused-port */
    // match stage, by lane, and completion halves at ingress, read with two lanes only
    input logic [LANES-1:0] commit_valid,
    input progress_t [LANES-1:0] commit_progress,
    input logic [LANES-1:0] head_beat,
    input logic [LANES-1:0][IDX_W-1:0] head_tag,
    input logic [LANES-1:0] checked,
    input logic [LANES-1:0] is_fwd,
    input logic [LANES-1:0] is_late,
    input logic [LANES-1:0] is_unexp,
    input logic [LANES-1:0] event_valid,
    input err_type_e [LANES-1:0] event_type,
    input tlp_hdr_t [LANES-1:0] cpl_hdr,
    input logic [LANES-1:0][10:0] cpl_payload_dw,
    input logic [LANES-1:0] cpl_hdr_err,
    /* slang lint_on unused-port */
    input logic [LANES-1:0] cpl_valid,

    // timeout settings and quiet
    input logic [PRESCALE_W-1:0] tmo_prescale,
    input logic [AGE_W-1:0] tmo_limit,
    input logic settings_write,
    input logic expire_hold
);

  // copies of each tag in the free list, from what enters and leaves it
  logic [TAGS-1:0][1:0] copies;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copies <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        copies[t] <= copies[t] - 2'(tag_take && tag_offer == IDX_W'(t)) +
            2'(free_push && free_push_tag == IDX_W'(t)) +
            2'(release_second_q && release_second_tag_q == IDX_W'(t)) +
            2'(unquar_valid && unquar_tag == IDX_W'(t));
      end
    end
  end

  logic [TAGS-1:0] single_copy;

  always_comb begin
    for (int t = 0; t < TAGS; t++) single_copy[t] = copies[t] <= 2'd1;
  end

  a_free_list_unique :
  assert property (@(posedge clk) disable iff (!rst_n) single_copy == '1);

  a_free_list_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count <= (IDX_W + 1)'(TAGS) && free_wr_ptr == free_rd_ptr + IDX_W'(free_count));

  a_free_list_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      !init_active || (free_rd_ptr == '0 && free_count == (IDX_W + 1)'(init_tag) && live == '0 &&
      quar == '0 && !take_valid_q && !alloc_valid && !release_q && !release_second_q));

  a_tag_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active || 32'(free_count) + 32'(take_valid_q) + 32'(alloc_valid) + 32'(release_q) +
      32'(release_second_q) + $countones(
      live
  ) + $countones(
      quar
  ) == TAGS);

  logic [LANES-1:0] released_live;
  logic [LANES-1:0] released_unexpired;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      released_live[lane] = !release_valid[lane] || live[state_tag[lane]];
      released_unexpired[lane] = !release_valid[lane] || !expire_valid ||
          state_tag[lane] != expire_tag;
    end
  end

  a_release_of_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) released_live == '1);

  a_release_expiry_apart :
  assert property (@(posedge clk) disable iff (!rst_n) released_unexpired == '1);

  // Two completion lanes. The high half's header fields reach the match stage three cycles
  // after ingress.
  if (LANES > 1) begin : g_two_lanes
    logic [2:0] hdr_err_q;
    logic [2:0][2:0] status_q;
    logic [2:0] has_data_q;
    logic [2:0][11:0] byte_count_q;
    logic [2:0][LA_W-1:0] lower_addr_q;
    logic [2:0][10:0] payload_dw_q;

    always_ff @(posedge clk) begin
      hdr_err_q <= {hdr_err_q[1:0], cpl_hdr_err[1]};
      status_q <= {status_q[1:0], cpl_hdr[1].cpl_status};
      has_data_q <= {has_data_q[1:0], cpl_hdr[1].has_data};
      byte_count_q <= {byte_count_q[1:0], cpl_hdr[1].byte_count};
      lower_addr_q <= {lower_addr_q[1:0], cpl_hdr[1].lower_addr};
      payload_dw_q <= {payload_dw_q[1:0], cpl_payload_dw[1]};
    end

    logic [BC_W-1:0] owed;
    logic [BC_W:0] covered;
    logic continues;
    logic high_head;
    logic low_advanced;
    logic low_released;
    logic [LANES-1:0] expiry_late;

    assign owed = (byte_count_q[2] == '0) ? BC_W'(4096) : BC_W'(byte_count_q[2]);
    assign covered = (BC_W + 1)'({payload_dw_q[2], 2'b00}) - (BC_W + 1)'(lower_addr_q[2][1:0]);
    assign continues = has_data_q[2] && payload_dw_q[2] != '0 &&
        covered < (BC_W + 1)'(owed) + (BC_W + 1)'(4) && owed == commit_progress[0].byte_count &&
        lower_addr_q[2] == commit_progress[0].lower_addr;
    assign high_head = head_beat[1] && head_tag[1] == state_tag[0];
    assign low_advanced = commit_valid[0] && high_head && checked[1] && status_q[2] == CPL_SC;
    assign low_released = release_valid[0] && high_head && !hdr_err_q[2];

    always_comb begin
      for (int lane = 0; lane < LANES; lane++) begin
        expiry_late[lane] = !expire_valid ||
            (!(head_beat[lane] && checked[lane] && head_tag[lane] == expire_tag) ||
             is_late[lane]) && !(commit_valid[lane] && state_tag[lane] == expire_tag);
      end
    end

    a_release_once :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(release_valid[0] && release_valid[1] && state_tag[0] == state_tag[1]));

    a_high_continues_advance :
    assert property (@(posedge clk) disable iff (!rst_n) low_advanced |-> is_fwd[1] == continues);

    a_high_unexpected_after_release :
    assert property (@(posedge clk) disable iff (!rst_n)
        low_released |-> is_unexp[1] && event_valid[1] && event_type[1] == ERR_CPL_UNEXPECTED);

    a_expiry_between_beats :
    assert property (@(posedge clk) disable iff (!rst_n) expiry_late == '1);
  end

  // Cycles a live tag has waited with no completion half, no take and no change of the
  // timeout settings. Cycles in which the expiry candidate is held back for room are not
  // counted, as in the specification's bound. Past the bound the tag must have expired.
  localparam int unsigned WAIT_W = 40;

  logic [TAGS-1:0][WAIT_W-1:0] waited;
  logic [WAIT_W-1:0] bound;
  logic [TAGS-1:0] in_bound;

  assign bound = WAIT_W'(tmo_limit) * WAIT_W'(tmo_prescale) + WAIT_W'(tmo_prescale) +
      WAIT_W'(TAGS + 4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else begin
      for (int t = 0; t < TAGS; t++) begin
        if (!live[t] || busy[t] || cpl_valid != '0 || tag_take || settings_write) begin
          waited[t] <= '0;
        end else if (!expire_hold && waited[t] != '1) begin
          waited[t] <= waited[t] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int t = 0; t < TAGS; t++) in_bound[t] = tmo_limit == '0 || waited[t] <= bound;
  end

  a_live_tag_timeout_bound :
  assert property (@(posedge clk) disable iff (!rst_n) in_bound == '1);

endmodule

bind nk_np_tracker nk_np_tracker_formal_chk #(
    .TAGS (TAGS),
    .LANES(LANES)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .init_active(u_alloc.init_active),
    .init_tag(u_alloc.init_tag),
    .free_rd_ptr(u_alloc.free_rd_ptr),
    .free_wr_ptr(u_alloc.free_wr_ptr),
    .free_count(u_alloc.free_count),
    .free_push(u_alloc.free_push),
    .free_push_tag(u_alloc.free_push_tag),
    .tag_take(tag.take),
    .tag_offer(tag_offer),
    .take_valid_q(u_alloc.take_valid_q),
    .alloc_valid(alloc_valid),
    .release_q(u_alloc.release_q),
    .release_second_q(u_alloc.release_second_q),
    .release_second_tag_q(u_alloc.release_second_tag_q),
    .live(u_state.live),
    .busy(u_state.busy),
    .quar(u_state.quar),
    .release_valid(release_valid),
    .state_tag(state_tag),
    .expire_valid(expire_valid),
    .expire_tag(expire_tag),
    .unquar_valid(unquar_valid),
    .unquar_tag(unquar_tag),
    .commit_valid(commit_valid),
    .commit_progress(commit_progress),
    .head_beat(u_match.head_beat),
    .head_tag(head_tag),
    .checked(u_match.checked),
    .is_fwd(u_match.is_fwd),
    .is_late(u_match.is_late),
    .is_unexp(u_match.is_unexp),
    .event_valid(event_valid),
    .event_type(event_type),
    .cpl_valid(cpl_ing.valid),
    .cpl_hdr(cpl_ing.hdr),
    .cpl_payload_dw(cpl_ing.payload_dw),
    .cpl_hdr_err(cpl_ing.hdr_err),
    .tmo_prescale(tmo_prescale),
    .tmo_limit(tmo_limit),
    .settings_write(dword_write != '0),
    .expire_hold(u_state.expire_hold)
);

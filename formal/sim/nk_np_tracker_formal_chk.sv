// Simulation twins of the non-posted tracker proofs
module nk_np_tracker_formal_chk
  import nk_npt_pkg::*;
#(
    parameter  int unsigned TAGS  = 256,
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

    // tag flags
    input logic [TAGS-1:0] live,
    input logic [TAGS-1:0] busy,
    input logic [TAGS-1:0] quar,
    input logic release_valid,
    input logic [IDX_W-1:0] state_tag,
    input logic expire_valid,
    input logic [IDX_W-1:0] expire_tag,
    input logic unquar_valid,
    input logic [IDX_W-1:0] unquar_tag,

    // timeout settings and quiet
    input logic [PRESCALE_W-1:0] tmo_prescale,
    input logic [AGE_W-1:0] tmo_limit,
    input logic settings_write,
    input logic cpl_beat,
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
      quar == '0 && !take_valid_q && !alloc_valid && !release_q));

  a_tag_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_active || 32'(free_count) + 32'(take_valid_q) + 32'(alloc_valid) + 32'(release_q) +
      $countones(
      live
  ) + $countones(
      quar
  ) == TAGS);

  a_release_of_live_tag :
  assert property (@(posedge clk) disable iff (!rst_n) !release_valid || live[state_tag]);

  a_release_expiry_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
      !release_valid || !expire_valid || state_tag != expire_tag);

  // Cycles a live tag has waited with no completion beat, no take and no change of the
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
        if (!live[t] || busy[t] || cpl_beat || tag_take || settings_write) begin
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
    .TAGS(TAGS)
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
    .live(u_state.live),
    .busy(u_state.busy),
    .quar(u_state.quar),
    .release_valid(release_valid),
    .state_tag(state_tag),
    .expire_valid(expire_valid),
    .expire_tag(expire_tag),
    .unquar_valid(unquar_valid),
    .unquar_tag(unquar_tag),
    .tmo_prescale(tmo_prescale),
    .tmo_limit(tmo_limit),
    .settings_write(dword_write != '0),
    .cpl_beat(cpl_ing.valid[0]),
    .expire_hold(u_state.expire_hold)
);

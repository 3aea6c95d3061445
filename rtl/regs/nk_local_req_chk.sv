// Assertions for nk_local_req
module nk_local_req_chk
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 1,
    localparam int unsigned CAPACITY = LANES * LOCAL_REQ_ENTRIES,
    localparam int unsigned COUNT_W = $clog2(CAPACITY + 1),
    localparam int unsigned MOVE_W = $clog2(LANES + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [LANES-1:0] lreq_valid,
    input logic [LANES-1:0] stage_valid,
    input logic pop,
    input logic [MOVE_W-1:0] push_count,
    input logic [MOVE_W-1:0] pop_count,
    input logic [LANES-1:0] bank_push,
    input logic [LANES-1:0] bank_pop,
    input logic [LANES-1:0] bank_full,
    input logic [LANES-1:0] bank_empty,
    input logic queue_full,
    input logic queue_empty,
    input logic [COUNT_W-1:0] queue_count,
    input logic lc_valid,
    input logic lc_ready,
    input logic out_free,
    input logic [HDR_W-1:0] lc_hdr,
    input logic [63:0] lc_data,
    input logic tmo_valid,
    input logic tmo_ready,
    input logic take_queue,
    input logic take_timeout,
    input logic take_refuse,
    input logic queue_ready,
    input logic discard,
    input logic refuse_valid,
    input logic refuse_ready,
    input logic [1:0] cr_np_hdr
);

  // the queue covers every NP header credit
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) stage_valid != '0 && queue_full |-> pop);

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= CAPACITY);

  a_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(queue_count) + int'(push_count) - int'(pop_count) <= CAPACITY);

  // each bank takes and gives at most one entry a cycle, and never past its ends
  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    a_bank_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_push[bank] && bank_full[bank] |-> bank_pop[bank]);

    a_bank_filled :
    assert property (@(posedge clk) disable iff (!rst_n) bank_pop[bank] |-> !bank_empty[bank]);
  end

  // two entries in a cycle land in both banks, and the banks move in turn
  a_moves_per_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(
      bank_push
  ) == int'(push_count) && $countones(
      bank_pop
  ) == int'(pop_count));

  a_push_count :
  assert property (@(posedge clk) disable iff (!rst_n) int'(push_count) == $countones(stage_valid));

  // Credit ledger: every request held in the capture stage or the queue is covered by an NP
  // header credit not yet released, and no more are out than the queue holds.
  int credits_out;

  always_ff @(posedge clk) begin
    if (!rst_n) credits_out <= 0;
    else credits_out <= credits_out + $countones(lreq_valid) - int'(cr_np_hdr);
  end

  a_credit_covers :
  assert property (@(posedge clk) disable iff (!rst_n) int'(queue_count) + $countones(
      stage_valid
  ) <= credits_out)
  else
    $error(
        "local request queue holds %0d with %0d credits out",
        int'(queue_count) + $countones(
            stage_valid
        ),
        credits_out
    );

  a_credit_limit :
  assert property (@(posedge clk) disable iff (!rst_n) credits_out <= CAPACITY)
  else $error("local requests beyond the %0d NP header credits", CAPACITY);

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !queue_empty);

  a_one_winner :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {take_queue, take_timeout, take_refuse}
  ));

  // containment: dropped requests come from the queue and give their credit back
  a_discard_queued :
  assert property (@(posedge clk) disable iff (!rst_n) discard |-> !queue_empty);

  a_discard_credit :
  assert property (@(posedge clk) disable iff (!rst_n) discard |=> cr_np_hdr != '0);

  a_refuse_handshake :
  assert property (@(posedge clk) disable iff (!rst_n) refuse_valid |-> refuse_ready);

  // LC handshake
  a_lc_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lc_valid && !lc_ready |=> lc_valid && $stable(
      lc_hdr
  ) && $stable(
      lc_data
  ));

  // neither side waits more than one turn while LC drains
  a_timeout_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      tmo_valid && out_free ##1 tmo_valid && out_free |-> take_timeout || $past(
      take_timeout
  ));

  a_queue_served :
  assert property (@(posedge clk) disable iff (!rst_n)
      queue_ready && out_free ##1 queue_ready && out_free |-> take_queue || $past(
      take_queue
  ));

  // the reset has taken hold from its second cycle
  a_no_timeout_in_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !tmo_ready);

  // the tracker's timeout requests follow valid and ready
  m_tmo_hold :
  assume property (@(posedge clk) disable iff (!rst_n) tmo_valid && !tmo_ready |=> tmo_valid);

endmodule

bind nk_local_req nk_local_req_chk #(
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lreq_valid(lreq.valid),
    .stage_valid(stage_valid),
    .pop(pop),
    .push_count(push_count),
    .pop_count(pop_count),
    .bank_push(bank_push),
    .bank_pop(bank_pop),
    .bank_full(bank_full),
    .bank_empty(bank_empty),
    .queue_full(queue_full),
    .queue_empty(queue_empty),
    .queue_count(queue_count),
    .lc_valid(lc.valid),
    .lc_ready(lc.ready),
    .out_free(out_free),
    .lc_hdr(lc.hdr),
    .lc_data(lc.data),
    .tmo_valid(tmo.valid),
    .tmo_ready(tmo.ready),
    .take_queue(take_queue),
    .take_timeout(take_timeout),
    .take_refuse(take_refuse),
    .queue_ready(queue_ready),
    .discard(discard),
    .refuse_valid(refuse.valid),
    .refuse_ready(refuse.ready),
    .cr_np_hdr(cr_rel.np_hdr)
);

// Log writer assertions
module nk_logwr_chk
  import nk_pkg::*;
#(
    parameter int unsigned GUESTS = MAX_GUESTS
) (
    input logic clk,
    input logic rst_n,
    nk_qwr_if.src lp,
    input logic rec_push,
    input logic rec_ready,
    input logic [GUEST_W-1:0] rec_guest,
    input logic [2:0] accept,
    input logic [3:0] room,
    input logic [5:0] count,
    input logic [2:0] pop,
    input logic tlp_active,
    input logic start_tlp,
    input logic start_close,
    input logic [5:0] tlp_slots,
    input logic [5:0] head_run,
    input logic [GUEST_W-1:0] head_guest,
    input logic [7:0][GUEST_W-1:0] run_guest,
    input logic [2:0] run_rd,
    input logic [7:0][5:0] run_len,
    input logic [5:0] head_len,
    input logic [GUEST_W-1:0] close_next,
    input logic [2:0] max_payload,
    input logic [MAX_GUESTS-1:0] pipe_clear,
    input logic [MAX_GUESTS-1:0] drain_done,
    input logic [MAX_GUESTS-1:0] epoch_done,
    input logic [MAX_GUESTS-1:0] rec_busy,
    input logic [MAX_GUESTS-1:0][5:0] guest_slots,
    input logic out_record,
    input logic out_crec,
    input logic [GUEST_W-1:0] out_guest,
    input logic out_valid,
    input logic lp_request,
    input logic [GUEST_W-1:0] close_guest,
    input logic [MAX_GUESTS-1:0] draining,
    input logic [MAX_GUESTS-1:0] old_parity,
    input logic [MAX_GUESTS-1:0][1:0] ovf_parity,
    input logic [MAX_GUESTS-1:0][1:0] ovf_mark
);

  localparam int unsigned CREC_OVF_BIT = HDR_W + EPOCH_W;

  logic in_tlp;
  logic [5:0] slots_total;

  always_ff @(posedge clk) begin
    if (!rst_n) in_tlp <= 1'b0;
    else if (lp.valid[0] && lp.ready) in_tlp <= !lp.eop[0];
  end

  always_comb begin
    slots_total = '0;
    for (int g = 0; g < MAX_GUESTS; g++) slots_total += guest_slots[g];
  end

  a_head_guest :
  assert property (@(posedge clk) disable iff (!rst_n) head_guest == run_guest[run_rd]);

  a_head_len :
  assert property (@(posedge clk) disable iff (!rst_n) head_len == run_len[run_rd]);

  a_lp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lp.valid[0] && !lp.ready |=> lp.valid[0] && $stable(
      lp.data[0]
  ) && $stable(
      lp.sop[0]
  ) && $stable(
      lp.eop[0]
  ) && $stable(
      lp.dw_count[0]
  ));

  // LP's turn logic reads the request, so a beat that LP has not taken stays requested
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lp_request && !(lp.valid[0] && lp.ready) |=> lp_request);

  a_valid_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp.valid[0] == (lp_request && (!out_crec || lp.ready)));

  // the completion record is never refused, so its flag can follow the epoch while it waits
  a_crec_not_refused :
  assert property (@(posedge clk) disable iff (!rst_n) lp.valid[0] && out_crec |-> lp.ready);

  a_crec_guest_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_crec |-> draining[close_guest] && !epoch_done[close_guest]
      && out_guest == close_guest);

  // the flag is the epoch's overflow state, with the marks of the cycle, when LP takes it
  a_crec_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp.valid[0] && lp.ready && out_crec |-> lp.data[0][CREC_OVF_BIT] == (
      ovf_parity[close_guest][old_parity[close_guest]]
      || ovf_mark[close_guest][old_parity[close_guest]]));

  a_lp_framing :
  assert property (@(posedge clk) disable iff (!rst_n) lp.valid[0] |-> lp.sop[0] == !in_tlp);

  a_lp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp.valid[0] && lp.sop[0] |-> {lp.payload_dw[0], 2'b00} <= size_code_bytes(
      max_payload
  ));

  a_buffer_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= 6'd32 && 6'(pop) <= count && (!rec_push || rec_ready));

  a_guest_slots_sum :
  assert property (@(posedge clk) disable iff (!rst_n) slots_total == count);

  a_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(accept) <= room);

  // the buffer write reads only the slots of one group
  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n) accept <= 3'd5);

  a_push_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> 32'(rec_guest) < GUESTS);

  // a record TLP holds slots of one guest only, after that guest's old epoch left the pipe
  a_tlp_one_guest :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_tlp |-> 6'(tlp_slots) <= head_run && pipe_clear[head_guest]);

  a_close_when_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_close |-> drain_done[close_next] && guest_slots[close_next] == '0 && !tlp_active);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && epoch_done != '0 |=> epoch_done == '0);

  a_done_one_guest :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(epoch_done));

  // The close of one guest: producer index, completion record, epoch_done, and no record of
  // that guest in between.
  for (genvar g = 0; g < GUESTS; g++) begin : g_guest
    typedef enum logic [1:0] {
      SEQ_OPEN,
      SEQ_PIDX,
      SEQ_CREC
    } seq_e;

    seq_e seq;
    logic pidx_taken;
    logic crec_taken;

    assign pidx_taken = lp.valid[0] && lp.ready && lp.sop[0] && !out_record && !out_crec
        && out_guest == GUEST_W'(g);
    assign crec_taken = lp.valid[0] && lp.ready && out_crec && out_guest == GUEST_W'(g);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        seq <= SEQ_OPEN;
      end else if (pidx_taken) begin
        seq <= SEQ_PIDX;
      end else if (crec_taken) begin
        seq <= SEQ_CREC;
      end else if (epoch_done[g]) begin
        seq <= SEQ_OPEN;
      end
    end

    a_pidx_first :
    assert property (@(posedge clk) disable iff (!rst_n) pidx_taken |-> seq == SEQ_OPEN);

    a_crec_after_pidx :
    assert property (@(posedge clk) disable iff (!rst_n) crec_taken |-> seq == SEQ_PIDX);

    a_irq_after_crec :
    assert property (@(posedge clk) disable iff (!rst_n) epoch_done[g] |-> seq == SEQ_CREC);

    a_no_record_in_close :
    assert property (@(posedge clk) disable iff (!rst_n)
        seq != SEQ_OPEN |-> !rec_busy[g] && !(rec_push && rec_guest == GUEST_W'(g)));
  end

endmodule

bind nk_logwr nk_logwr_chk #(
    .GUESTS(GUESTS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lp(lp),
    .rec_push(rec_push),
    .rec_ready(rec_ready),
    .rec_guest(rec_guest),
    .accept(accept),
    .room(room),
    .count(count),
    .pop(pop),
    .tlp_active(tlp_active),
    .start_tlp(start_tlp),
    .start_close(start_close),
    .tlp_slots(tlp_slots),
    .head_run(head_run),
    .head_guest(head_guest),
    .run_guest(run_guest),
    .run_rd(run_rd),
    .run_len(run_len),
    .head_len(head_len),
    .close_next(close_next),
    .max_payload(max_payload),
    .pipe_clear(pipe_clear),
    .drain_done(drain_done),
    .epoch_done(epoch_done),
    .rec_busy(rec_busy),
    .guest_slots(guest_slots),
    .out_record(out_record),
    .out_crec(out_crec),
    .out_guest(out_guest),
    .out_valid(out_valid),
    .lp_request(lp_request),
    .close_guest(close_guest),
    .draining(draining),
    .old_parity(old_parity),
    .ovf_parity(ovf_parity),
    .ovf_mark(ovf_mark)
);

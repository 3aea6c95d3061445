// Log writer assertions
module nk_logwr_chk
  import nk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    nk_qwr_if.src lp,
    input logic rec_push,
    input logic rec_ready,
    input logic [2:0] accept,
    input logic [3:0] room,
    input logic [5:0] count,
    input logic [2:0] pop,
    input logic tlp_active,
    input logic [2:0] max_payload,
    input logic pipe_clear,
    input logic epoch_done
);

  logic in_tlp;

  always_ff @(posedge clk) begin
    if (!rst_n) in_tlp <= 1'b0;
    else if (lp.valid && lp.ready) in_tlp <= !lp.eop;
  end

  a_lp_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && lp.valid && !lp.ready |=> lp.valid && $stable(
      lp.data
  ) && $stable(
      lp.sop
  ) && $stable(
      lp.eop
  ) && $stable(
      lp.dw_count
  ));

  a_lp_framing :
  assert property (@(posedge clk) disable iff (!rst_n) lp.valid |-> lp.sop == !in_tlp);

  a_lp_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      lp.valid && lp.sop |-> {lp.payload_dw, 2'b00} <= size_code_bytes(
      max_payload
  ));

  a_buffer_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      count <= 6'd32 && 6'(pop) <= count && (!rec_push || rec_ready));

  a_ring_space :
  assert property (@(posedge clk) disable iff (!rst_n) 4'(accept) <= room);

  // the buffer write reads only the slots of one group
  a_group_bound :
  assert property (@(posedge clk) disable iff (!rst_n) accept <= 3'd5);

  a_records_after_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) pop != '0 && !tlp_active |-> pipe_clear);

  a_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && epoch_done |=> !epoch_done);

endmodule

bind nk_logwr nk_logwr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lp(lp),
    .rec_push(rec_push),
    .rec_ready(rec_ready),
    .accept(accept),
    .room(room),
    .count(count),
    .pop(pop),
    .tlp_active(tlp_active),
    .max_payload(max_payload),
    .pipe_clear(pipe_clear),
    .epoch_done(epoch_done)
);

// Half queue checks: no overflow of the banks or the output buffer, no pop beyond the head,
// and the held count that the start test reads
module nk_egress_half_q_chk #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] bank_write_count,
    input logic [ADDR_W:0] bank_count,
    input logic [1:0] fill_count,
    input logic [1:0] pop_count,
    input logic [2:0] slot_count,
    input logic [1:0] in_flight,
    input logic [2:0] ahead
);

  a_bank_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(bank_count) + 32'(bank_write_count) <= DEPTH)
  else $error("egress half queue bank overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_count) + 32'(fill_count) - 32'(pop_count) <= 6 &&
      32'(slot_count) + 32'(in_flight) <= 6)
  else $error("egress half queue output buffer overflow");

  a_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ahead) == 32'(slot_count) + 32'(in_flight))
  else $error("egress half queue count of held halves is off");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_count <= 2'(slot_count > 3'd1 ? 2 : slot_count))
  else $error("pop beyond the head of an egress half queue");

endmodule

bind nk_egress_half_q nk_egress_half_q_chk #(.DEPTH(DEPTH)) u_chk (.*);

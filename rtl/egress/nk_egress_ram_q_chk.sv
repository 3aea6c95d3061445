// RAM queue checks: no overflow of the RAM or the output buffer, no pop when empty
module nk_egress_ram_q_chk #(
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic ram_write,
    input logic [ADDR_W:0] ram_count,
    input logic pop,
    input logic fill,
    input logic head_valid,
    input logic [1:0] slot_count
);

  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_count < (ADDR_W + 1)'(DEPTH))
  else $error("egress RAM queue overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill && !pop |-> slot_count < 2'd3)
  else $error("egress output buffer overflow");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop of an empty egress queue");

endmodule

bind nk_egress_ram_q nk_egress_ram_q_chk #(.DEPTH(DEPTH)) u_chk (.*);

// RAM queue checks: no overflow, no pop when empty, read-ahead lands in a free place
module nk_egress_ram_q_chk #(
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic ram_write,
    input logic [ADDR_W:0] ram_count,
    input logic pop,
    input logic head_valid,
    input logic skid_valid,
    input logic fill
);

  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n) ram_write |-> ram_count < (ADDR_W + 1)'(DEPTH))
  else $error("egress RAM queue overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n) fill && !pop |-> !(head_valid && skid_valid))
  else $error("egress output buffer overflow");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> head_valid)
  else $error("pop of an empty egress queue");

  a_skid_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) skid_valid |-> head_valid)
  else $error("egress output buffer out of order");

endmodule

bind nk_egress_ram_q nk_egress_ram_q_chk #(.DEPTH(DEPTH)) u_chk (.*);

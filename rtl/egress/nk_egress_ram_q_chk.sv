// RAM queue checks: no overflow of the banks or the output buffer, no pop beyond the head,
// and with two lanes the held count that the start test reads
module nk_egress_ram_q_chk #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned LANES  = 1,
    localparam int unsigned ADDR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(LANES + 1),
    localparam int unsigned SLOTS  = 3 * LANES,
    localparam int unsigned SLOT_W = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [CNT_W-1:0] bank_write_count,
    input logic [ADDR_W:0] ram_count,
    input logic [CNT_W-1:0] fill_count,
    input logic [CNT_W-1:0] pop,
    input logic [SLOT_W-1:0] slot_count,
    input logic [CNT_W-1:0] in_flight,
    input logic [SLOT_W-1:0] held
);

  a_ram_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(ram_count) + 32'(bank_write_count) <= DEPTH)
  else $error("egress RAM queue overflow");

  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(slot_count) + 32'(fill_count) - 32'(pop) <= SLOTS &&
      32'(slot_count) + 32'(in_flight) <= SLOTS)
  else $error("egress output buffer overflow");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pop) <= 32'(slot_count))
  else $error("pop beyond the head of an egress queue");

  if (LANES > 1) begin : g_held
    a_ahead :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(held) == 32'(slot_count) + 32'(in_flight))
    else $error("egress queue count of held entries is off");
  end

endmodule

bind nk_egress_ram_q nk_egress_ram_q_chk #(
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_chk (.*);

// Credit accounting checks for one RX credit type
module nk_rx_credit_chk #(
    parameter int unsigned LANES      = 1,
    parameter int unsigned HDR_TOTAL  = 32,
    parameter int unsigned DATA_TOTAL = 256,
    parameter int unsigned HDR_CNT_W  = 8,
    parameter int unsigned DATA_CNT_W = 12,
    parameter int unsigned HDR_INC_W  = 8,
    parameter int unsigned DATA_INC_W = 12,
    parameter int unsigned HDR_REL_W  = 4,
    parameter int unsigned DATA_REL_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [LANES-1:0] consume,
    input logic [LANES-1:0][DATA_INC_W-1:0] consume_data,
    input logic [HDR_REL_W-1:0] release_hdr,
    input logic [DATA_REL_W-1:0] release_data,
    input logic [HDR_CNT_W-1:0] held_hdr,
    input logic [DATA_CNT_W-1:0] held_data,
    input logic [HDR_CNT_W-1:0] ctrl_hdr,
    input logic [DATA_CNT_W-1:0] ctrl_data,
    input logic [HDR_CNT_W-1:0] room_hdr,
    input logic [DATA_CNT_W-1:0] room_data,
    input logic [HDR_CNT_W-1:0] slack_hdr,
    input logic [DATA_CNT_W-1:0] slack_data,
    input logic [HDR_INC_W-1:0] inc_hdr,
    input logic [DATA_INC_W-1:0] inc_data
);

  // headers and data taken this cycle, all lanes together
  int unsigned taken_hdr;
  int unsigned taken_data;

  always_comb begin
    taken_hdr  = 0;
    taken_data = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (consume[lane]) begin
        taken_hdr  = taken_hdr + 1;
        taken_data = taken_data + 32'(consume_data[lane]);
      end
    end
  end

  // the controller spends only what it was given, both lanes of a beat together
  a_hdr_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume != '0 && link_up |-> 32'(ctrl_hdr) >= taken_hdr)
  else $error("controller sent a header beyond the credits returned");

  a_data_within_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      consume != '0 && link_up |-> 32'(ctrl_data) >= taken_data)
  else $error("controller sent data beyond the credits returned");

  // releases never exceed what was taken
  a_hdr_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_hdr) + taken_hdr >= 32'(release_hdr))
  else $error("header credits released beyond consumption");

  a_data_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_data) + taken_data >= 32'(release_data))
  else $error("data credits released beyond consumption");

  // advertised and held credit together never pass the buffer size
  a_hdr_total :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(held_hdr) + 32'(ctrl_hdr) <= HDR_TOTAL)
  else $error("header credit over the buffer size");

  a_data_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held_data) + 32'(ctrl_data) <= DATA_TOTAL)
  else $error("data credit over the buffer size");

  // room shadows the buffer size less the occupancy
  a_hdr_room :
  assert property (@(posedge clk) disable iff (!rst_n) room_hdr == HDR_CNT_W'(HDR_TOTAL) - held_hdr)
  else $error("header room out of step with the occupancy");

  a_data_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      room_data == DATA_CNT_W'(DATA_TOTAL) - held_data)
  else $error("data room out of step with the occupancy");

  // slack shadows the room less the controller's credit
  a_hdr_slack :
  assert property (@(posedge clk) disable iff (!rst_n) slack_hdr == room_hdr - ctrl_hdr)
  else $error("header slack out of step with room and credit");

  a_data_slack :
  assert property (@(posedge clk) disable iff (!rst_n) slack_data == room_data - ctrl_data)
  else $error("data slack out of step with room and credit");

  // nothing on the credit outputs with the link down, its first cycle included
  a_zero_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !link_up |-> inc_hdr == '0 && inc_data == '0)
  else $error("RX credit returned while the link is down");

  // nothing on the credit outputs in reset, its first cycle included, whatever the registers
  // hold
  a_zero_reset :
  assert property (@(posedge clk) !rst_n |-> inc_hdr == '0 && inc_data == '0)
  else $error("RX credit returned in reset");

  // an offer held back from the pins is no longer counted as the controller's
  a_ctrl_clear_link_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      !link_up |=> ctrl_hdr == '0 && ctrl_data == '0)
  else $error("controller credit still counted after a cycle with the link down");

endmodule

bind nk_rx_credit nk_rx_credit_chk #(
    .LANES     (LANES),
    .HDR_TOTAL (HDR_TOTAL),
    .DATA_TOTAL(DATA_TOTAL),
    .HDR_CNT_W (HDR_CNT_W),
    .DATA_CNT_W(DATA_CNT_W),
    .HDR_INC_W (HDR_INC_W),
    .DATA_INC_W(DATA_INC_W),
    .HDR_REL_W (HDR_REL_W),
    .DATA_REL_W(DATA_REL_W)
) u_chk (.*);

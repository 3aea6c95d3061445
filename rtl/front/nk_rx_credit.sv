// RX credit return for one credit type. We track the buffer space held by received TLPs and
// the credit the controller still holds, and advertise the difference as increments. Link
// down clears only what the controller holds, so at link up just the free space goes out.
module nk_rx_credit #(
    parameter  int unsigned HDR_TOTAL  = 32,
    parameter  int unsigned DATA_TOTAL = 256,
    parameter  int unsigned HDR_INC_W  = 8,
    parameter  int unsigned DATA_INC_W = 12,
    parameter  int unsigned HDR_REL_W  = 4,
    parameter  int unsigned DATA_REL_W = 10,
    localparam int unsigned HDR_SUM_W  = $clog2(HDR_TOTAL + 1) + 1,
    localparam int unsigned DATA_SUM_W = $clog2(DATA_TOTAL + 1) + 1,
    localparam int unsigned HDR_CNT_W  = (HDR_SUM_W > HDR_INC_W) ? HDR_SUM_W : HDR_INC_W,
    localparam int unsigned DATA_CNT_W = (DATA_SUM_W > DATA_INC_W) ? DATA_SUM_W : DATA_INC_W
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic consume,
    input logic [DATA_INC_W-1:0] consume_data,
    input logic [HDR_REL_W-1:0] release_hdr,
    input logic [DATA_REL_W-1:0] release_data,
    output logic [HDR_INC_W-1:0] inc_hdr,
    output logic [DATA_INC_W-1:0] inc_data
);

  localparam logic [HDR_CNT_W-1:0] HDR_FULL = HDR_CNT_W'(HDR_TOTAL);
  localparam logic [DATA_CNT_W-1:0] DATA_FULL = DATA_CNT_W'(DATA_TOTAL);
  localparam int unsigned HDR_FIELD_MAX = (1 << HDR_INC_W) - 1;
  localparam int unsigned DATA_FIELD_MAX = (1 << DATA_INC_W) - 1;
  localparam logic [HDR_CNT_W-1:0] HDR_INC_MAX =
      HDR_CNT_W'((HDR_FIELD_MAX < HDR_TOTAL) ? HDR_FIELD_MAX : HDR_TOTAL);
  localparam logic [DATA_CNT_W-1:0] DATA_INC_MAX =
      DATA_CNT_W'((DATA_FIELD_MAX < DATA_TOTAL) ? DATA_FIELD_MAX : DATA_TOTAL);

  // occupancy and the controller's unused credit
  logic [ HDR_CNT_W-1:0] held_hdr;
  logic [DATA_CNT_W-1:0] held_data;
  logic [ HDR_CNT_W-1:0] ctrl_hdr;
  logic [DATA_CNT_W-1:0] ctrl_data;

  logic [ HDR_CNT_W-1:0] owed_hdr;
  logic [DATA_CNT_W-1:0] owed_data;
  logic [ HDR_CNT_W-1:0] give_hdr;
  logic [DATA_CNT_W-1:0] give_data;
  logic [ HDR_CNT_W-1:0] take_hdr;
  logic [DATA_CNT_W-1:0] take_data;
  logic [ HDR_CNT_W-1:0] ctrl_hdr_sum;
  logic [DATA_CNT_W-1:0] ctrl_data_sum;

  assign take_hdr  = HDR_CNT_W'(consume);
  assign take_data = consume ? consume_data : '0;

  logic [ HDR_CNT_W-1:0] used_hdr;
  logic [DATA_CNT_W-1:0] used_data;

  assign used_hdr  = held_hdr + ctrl_hdr;
  assign used_data = held_data + ctrl_data;
  assign owed_hdr  = (used_hdr < HDR_FULL) ? HDR_FULL - used_hdr : '0;
  assign owed_data = (used_data < DATA_FULL) ? DATA_FULL - used_data : '0;

  always_comb begin
    give_hdr  = '0;
    give_data = '0;
    if (link_up) begin
      give_hdr  = (owed_hdr > HDR_INC_MAX) ? HDR_INC_MAX : owed_hdr;
      give_data = (owed_data > DATA_INC_MAX) ? DATA_INC_MAX : owed_data;
    end
  end

  // the controller cannot spend more than it was given; saturate to stay safe if it does
  assign ctrl_hdr_sum  = ctrl_hdr + give_hdr;
  assign ctrl_data_sum = ctrl_data + give_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_hdr  <= '0;
      held_data <= '0;
      ctrl_hdr  <= '0;
      ctrl_data <= '0;
      inc_hdr   <= '0;
      inc_data  <= '0;
    end else begin
      held_hdr  <= held_hdr + take_hdr - HDR_CNT_W'(release_hdr);
      held_data <= held_data + take_data - DATA_CNT_W'(release_data);
      if (!link_up) begin
        ctrl_hdr  <= '0;
        ctrl_data <= '0;
      end else begin
        ctrl_hdr  <= (ctrl_hdr_sum > take_hdr) ? ctrl_hdr_sum - take_hdr : '0;
        ctrl_data <= (ctrl_data_sum > take_data) ? ctrl_data_sum - take_data : '0;
      end
      inc_hdr  <= give_hdr[HDR_INC_W-1:0];
      inc_data <= give_data[DATA_INC_W-1:0];
    end
  end

endmodule

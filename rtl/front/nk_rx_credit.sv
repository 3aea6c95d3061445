// RX credit return for one credit type. We track the buffer space held by received TLPs and
// the credit the controller still holds, and advertise the difference as increments. Link
// down clears only what the controller holds, so at link up just the free space goes out,
// and the outputs are zero in every cycle with the link down. Each lane can take one TLP's
// credit per cycle.
module nk_rx_credit #(
    parameter  int unsigned LANES      = 1,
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
    // the link_up and rst_n pins alone, for the output gate
    input logic pins_on,
    input logic [LANES-1:0] consume,
    input logic [LANES-1:0][DATA_INC_W-1:0] consume_data,
    input logic [HDR_REL_W-1:0] release_hdr,
    input logic [DATA_REL_W-1:0] release_data,
    output logic [HDR_INC_W-1:0] inc_hdr,
    output logic [DATA_INC_W-1:0] inc_data
);

  localparam logic [HDR_CNT_W-1:0] HDR_FULL = HDR_CNT_W'(HDR_TOTAL);
  localparam logic [DATA_CNT_W-1:0] DATA_FULL = DATA_CNT_W'(DATA_TOTAL);
  localparam int unsigned HDR_FIELD_MAX = (1 << HDR_INC_W) - 1;
  localparam int unsigned DATA_FIELD_MAX = (1 << DATA_INC_W) - 1;
  localparam int unsigned CASES = 1 << LANES;
  localparam logic [HDR_CNT_W-1:0] HDR_INC_MAX =
      HDR_CNT_W'((HDR_FIELD_MAX < HDR_TOTAL) ? HDR_FIELD_MAX : HDR_TOTAL);
  localparam logic [DATA_CNT_W-1:0] DATA_INC_MAX =
      DATA_CNT_W'((DATA_FIELD_MAX < DATA_TOTAL) ? DATA_FIELD_MAX : DATA_TOTAL);

  // occupancy, the controller's unused credit, and the buffer size less the occupancy
  logic [ HDR_CNT_W-1:0] held_hdr;
  logic [DATA_CNT_W-1:0] held_data;
  logic [ HDR_CNT_W-1:0] ctrl_hdr;
  logic [DATA_CNT_W-1:0] ctrl_data;
  logic [ HDR_CNT_W-1:0] room_hdr;
  logic [DATA_CNT_W-1:0] room_data;

  logic [ HDR_CNT_W-1:0] owed_hdr;
  logic [DATA_CNT_W-1:0] owed_data;
  logic [ HDR_CNT_W-1:0] give_hdr;
  logic [DATA_CNT_W-1:0] give_data;
  logic [ HDR_CNT_W-1:0] take_hdr;
  logic [DATA_CNT_W-1:0] take_data;

  always_comb begin
    take_hdr  = '0;
    take_data = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (consume[lane]) begin
        take_hdr  = take_hdr + HDR_CNT_W'(1);
        take_data = take_data + DATA_CNT_W'(consume_data[lane]);
      end
    end
  end

  // The buffer size less the occupancy and the controller's credit is kept in a register of
  // its own (slack), so no sum of occupancy and credit sits ahead of the give and the compares.
  // Held and controller credit never pass the buffer size, so slack is what is owed.
  logic [ HDR_CNT_W-1:0] slack_hdr;
  logic [DATA_CNT_W-1:0] slack_data;

  assign owed_hdr  = slack_hdr;
  assign owed_data = slack_data;

  always_comb begin
    give_hdr  = '0;
    give_data = '0;
    if (link_up) begin
      give_hdr  = (owed_hdr > HDR_INC_MAX) ? HDR_INC_MAX : owed_hdr;
      give_data = (owed_data > DATA_INC_MAX) ? DATA_INC_MAX : owed_data;
    end
  end

  // controller credit after this cycle
  //
  // We pick ctrl + give per outcome of the give compare instead of adding it, which keeps two
  // adders off the path from used. Below the cap the sum is room, at the cap ctrl + INC_MAX.
  // The result floors at zero in case the controller spends more than it was given.
  function automatic logic [HDR_CNT_W-1:0] hdr_left(input logic [HDR_CNT_W-1:0] sum,
                                                    input logic [HDR_CNT_W-1:0] take);
    return (sum > take) ? sum - take : '0;
  endfunction

  function automatic logic [DATA_CNT_W-1:0] data_left(input logic [DATA_CNT_W-1:0] sum,
                                                      input logic [DATA_CNT_W-1:0] take);
    return (sum > take) ? sum - take : '0;
  endfunction

  // which of the three sums applies
  logic hdr_owes_none;
  logic hdr_capped;
  logic hdr_below_cap;
  logic data_owes_none;
  logic data_capped;
  logic data_below_cap;

  assign hdr_owes_none  = slack_hdr == '0;
  assign data_owes_none = slack_data == '0;

  // the cap applies only where the buffer is larger than the increment field
  if (HDR_TOTAL > HDR_FIELD_MAX) begin : g_hdr_cap
    assign hdr_capped = slack_hdr > HDR_INC_MAX;
  end else begin : g_hdr_no_cap
    assign hdr_capped = 1'b0;
  end

  if (DATA_TOTAL > DATA_FIELD_MAX) begin : g_data_cap
    assign data_capped = slack_data > DATA_INC_MAX;
  end else begin : g_data_no_cap
    assign data_capped = 1'b0;
  end

  assign hdr_below_cap  = !hdr_owes_none && !hdr_capped;
  assign data_below_cap = !data_owes_none && !data_capped;

  // Header state after this cycle, once for each set of lanes that take a header. The consume
  // strobes wait on the class decode and arrive late, so they only pick among the cases at
  // the end instead of gating the operand of every adder.
  logic [CASES-1:0] pick;
  logic [CASES-1:0][HDR_CNT_W-1:0] hdr_spend;
  (* keep *) logic [CASES-1:0][HDR_CNT_W-1:0] ctrl_hdr_case;
  (* keep *) logic [CASES-1:0][HDR_CNT_W-1:0] room_hdr_case;
  (* keep *) logic [CASES-1:0][HDR_CNT_W-1:0] slack_hdr_case;

  for (genvar spend = 0; spend < CASES; spend++) begin : g_pick
    assign pick[spend] = consume == LANES'(spend);
    assign hdr_spend[spend] = HDR_CNT_W'($countones(spend));
  end

  for (genvar spend = 0; spend < CASES; spend++) begin : g_hdr_spend
    logic [HDR_CNT_W-1:0] left_none;
    logic [HDR_CNT_W-1:0] left_cap;
    logic [HDR_CNT_W-1:0] left_room;

    assign left_none = hdr_left(ctrl_hdr, hdr_spend[spend]);
    assign left_cap = hdr_left(ctrl_hdr + HDR_INC_MAX, hdr_spend[spend]);
    assign left_room = hdr_left(room_hdr, hdr_spend[spend]);

    // The results are merged by AND-OR, not by a mux. Synthesis folds a mux of subtractions
    // with a common operand into one subtractor behind the select, which would put the used
    // adder back in front of it.
    assign ctrl_hdr_case[spend] = ({HDR_CNT_W{hdr_owes_none}} & left_none) |
        ({HDR_CNT_W{hdr_capped}} & left_cap) | ({HDR_CNT_W{hdr_below_cap}} & left_room);
    assign room_hdr_case[spend] = room_hdr - hdr_spend[spend] + HDR_CNT_W'(release_hdr);

    // Slack by the same three cases as the credit. Where the spend takes all of a sum, the
    // credit floors at zero and slack is the new room.
    always_comb begin
      slack_hdr_case[spend] = room_hdr_case[spend];
      if (hdr_owes_none && ctrl_hdr > hdr_spend[spend]) begin
        slack_hdr_case[spend] = slack_hdr + HDR_CNT_W'(release_hdr);
      end
      if (hdr_capped && ctrl_hdr + HDR_INC_MAX > hdr_spend[spend]) begin
        slack_hdr_case[spend] = slack_hdr - HDR_INC_MAX + HDR_CNT_W'(release_hdr);
      end
      if (hdr_below_cap && room_hdr > hdr_spend[spend]) begin
        slack_hdr_case[spend] = HDR_CNT_W'(release_hdr);
      end
    end
  end

  // The cases are kept nets and merged by AND-OR. Synthesis otherwise sees the pick as a mux
  // and can fold the strobe back into the operand of the adders.
  logic [HDR_CNT_W-1:0] ctrl_hdr_next;
  logic [HDR_CNT_W-1:0] room_hdr_next;
  logic [HDR_CNT_W-1:0] slack_hdr_next;

  always_comb begin
    ctrl_hdr_next  = '0;
    room_hdr_next  = '0;
    slack_hdr_next = '0;
    for (int spend = 0; spend < CASES; spend++) begin
      ctrl_hdr_next  = ctrl_hdr_next | ({HDR_CNT_W{pick[spend]}} & ctrl_hdr_case[spend]);
      room_hdr_next  = room_hdr_next | ({HDR_CNT_W{pick[spend]}} & room_hdr_case[spend]);
      slack_hdr_next = slack_hdr_next | ({HDR_CNT_W{pick[spend]}} & slack_hdr_case[spend]);
    end
  end

  // data state after this cycle, for each set of lanes whose data is taken
  logic [CASES-1:0][DATA_CNT_W-1:0] data_spend;
  (* keep *)logic [CASES-1:0][DATA_CNT_W-1:0] ctrl_data_case;
  (* keep *)logic [CASES-1:0][DATA_CNT_W-1:0] room_data_case;
  (* keep *)logic [CASES-1:0][DATA_CNT_W-1:0] slack_data_case;

  for (genvar spend = 0; spend < CASES; spend++) begin : g_data_sum
    logic [DATA_CNT_W-1:0] sum;

    always_comb begin
      sum = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (((spend >> lane) & 1) != 0) sum = sum + DATA_CNT_W'(consume_data[lane]);
      end
    end

    assign data_spend[spend] = sum;
  end

  for (genvar spend = 0; spend < CASES; spend++) begin : g_data_spend
    logic [DATA_CNT_W-1:0] left_none;
    logic [DATA_CNT_W-1:0] left_cap;
    logic [DATA_CNT_W-1:0] left_room;

    assign left_none = data_left(ctrl_data, data_spend[spend]);
    assign left_cap = data_left(ctrl_data + DATA_INC_MAX, data_spend[spend]);
    assign left_room = data_left(room_data, data_spend[spend]);

    assign ctrl_data_case[spend] = ({DATA_CNT_W{data_owes_none}} & left_none) |
        ({DATA_CNT_W{data_capped}} & left_cap) | ({DATA_CNT_W{data_below_cap}} & left_room);
    assign room_data_case[spend] = room_data - data_spend[spend] + DATA_CNT_W'(release_data);

    always_comb begin
      slack_data_case[spend] = room_data_case[spend];
      if (data_owes_none && ctrl_data > data_spend[spend]) begin
        slack_data_case[spend] = slack_data + DATA_CNT_W'(release_data);
      end
      if (data_capped && ctrl_data + DATA_INC_MAX > data_spend[spend]) begin
        slack_data_case[spend] = slack_data - DATA_INC_MAX + DATA_CNT_W'(release_data);
      end
      if (data_below_cap && room_data > data_spend[spend]) begin
        slack_data_case[spend] = DATA_CNT_W'(release_data);
      end
    end
  end

  logic [DATA_CNT_W-1:0] ctrl_data_next;
  logic [DATA_CNT_W-1:0] room_data_next;
  logic [DATA_CNT_W-1:0] slack_data_next;

  always_comb begin
    ctrl_data_next  = '0;
    room_data_next  = '0;
    slack_data_next = '0;
    for (int spend = 0; spend < CASES; spend++) begin
      ctrl_data_next  = ctrl_data_next | ({DATA_CNT_W{pick[spend]}} & ctrl_data_case[spend]);
      room_data_next  = room_data_next | ({DATA_CNT_W{pick[spend]}} & room_data_case[spend]);
      slack_data_next = slack_data_next | ({DATA_CNT_W{pick[spend]}} & slack_data_case[spend]);
    end
  end

  // increments registered for the pins
  logic [HDR_INC_W-1:0] offer_hdr;
  logic [DATA_INC_W-1:0] offer_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_hdr <= '0;
      held_data <= '0;
      room_hdr <= HDR_FULL;
      room_data <= DATA_FULL;
      slack_hdr <= HDR_FULL;
      slack_data <= DATA_FULL;
      ctrl_hdr <= '0;
      ctrl_data <= '0;
      offer_hdr <= '0;
      offer_data <= '0;
    end else begin
      held_hdr  <= held_hdr + take_hdr - HDR_CNT_W'(release_hdr);
      held_data <= held_data + take_data - DATA_CNT_W'(release_data);
      room_hdr  <= room_hdr_next;
      room_data <= room_data_next;
      if (!link_up) begin
        ctrl_hdr   <= '0;
        ctrl_data  <= '0;
        slack_hdr  <= room_hdr_next;
        slack_data <= room_data_next;
      end else begin
        ctrl_hdr   <= ctrl_hdr_next;
        ctrl_data  <= ctrl_data_next;
        slack_hdr  <= slack_hdr_next;
        slack_data <= slack_data_next;
      end
      offer_hdr  <= give_hdr[HDR_INC_W-1:0];
      offer_data <= give_data[DATA_INC_W-1:0];
    end
  end

  // The offer was made while the link was up and the reset high. We gate it with the present
  // link_up and rst_n pins to keep it off the pins in the first cycle with the link down or
  // the reset low, and ctrl clears at the end of that cycle, which drops the held-back offer
  // from the count. The gate is on paths from those two pins to the credit pins and must stay
  // one level deep, so it takes the pins alone. The link_up input also carries the opening of
  // the credits after the initialization sweep, which closes again only in reset.
  assign inc_hdr  = offer_hdr & {HDR_INC_W{pins_on}};
  assign inc_data = offer_data & {DATA_INC_W{pins_on}};

endmodule

// x16 TX framing checks: credits never go negative or wrap with two charges per beat, the
// arbiter's data credits match the counts, whole TLPs on the pins half by half, nullify at the
// last half, prefixes at sop, idle in reset and while the link is down
module nk_tx_frame_wide_chk
  import nk_pkg::*;
#(
    parameter int unsigned LANES = 2,
    localparam int unsigned TYPES = 3,
    localparam int unsigned HDR_CNT_W = CR_HDR_W + 1,
    localparam int unsigned DATA_CNT_W = CR_DATA_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic [TYPES-1:0][1:0] charge,
    input logic [TYPES-1:0][CR_DATA_W:0] charge_data,
    input logic [TYPES-1:0] hdr_inf,
    input logic [TYPES-1:0] data_inf,
    input logic [TYPES-1:0][HDR_CNT_W-1:0] hdr_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_in,
    input logic [TYPES-1:0][CR_HDR_W-1:0] hdr_grant,
    input logic [TYPES-1:0][1:0] restore_count,
    input logic [TYPES-1:0][DATA_CNT_W-1:0] data_avail,
    input logic [LANES-1:0] half_valid,
    input logic [LANES-1:0] half_sop,
    input logic [LANES-1:0][1:0] half_cr_type,
    input logic [LANES-1:0] tx_valid,
    input logic [LANES-1:0] tx_sop,
    input logic [LANES-1:0] tx_eop,
    input logic [LANES-1:0] tx_nullify,
    input logic [LANES-1:0] tx_prefix_valid
);

  for (genvar t = 0; t < TYPES; t++) begin : g_type
    // the charge by type agrees with the halves' own starts
    logic [1:0] starts;

    always_comb begin
      starts = '0;
      for (int h = 0; h < LANES; h++)
      starts += 2'(half_valid[h] && half_sop[h] && half_cr_type[h] == 2'(t));
    end

    a_charge_by_type :
    assert property (@(posedge clk) disable iff (!rst_n) charge[t] == starts)
    else $error("charge by type differs from the halves' starts (type %0d)", t);

    a_hdr_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        !hdr_inf[t] |-> hdr_count[t] >= HDR_CNT_W'(charge[t]))
    else $error("header credits charged beyond those free (type %0d)", t);

    a_data_covered :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        !data_inf[t] |-> data_count[t] >= DATA_CNT_W'(charge_data[t]))
    else $error("data credits charged beyond those free (type %0d)", t);

    a_data_avail_exact :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_avail[t] == data_count[t] - DATA_CNT_W'(charge_data[t]))
    else $error("arbiter's data credits differ from the count less the charge (type %0d)", t);

    a_hdr_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, hdr_count[t]} + (HDR_CNT_W + 1)'(hdr_grant[t]) + (HDR_CNT_W + 1)'(restore_count[t])
        < (HDR_CNT_W + 1)'(1 << HDR_CNT_W))
    else $error("header credit count wraps (type %0d)", t);

    a_data_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        {1'b0, data_count[t]} + (DATA_CNT_W + 1)'(data_in[t]) < (DATA_CNT_W + 1)'(1 << DATA_CNT_W))
    else $error("data credit count wraps (type %0d)", t);
  end

  a_no_start_after_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      link_up
  ) |-> (half_valid & half_sop) == '0)
  else $error("TLP granted while the link was down");

  // pins: idle in reset and link down, each TLP's halves back to back
  logic pin_open;
  logic [LANES:0] open_at;

  always_comb begin
    open_at[0] = pin_open;
    for (int h = 0; h < LANES; h++) open_at[h+1] = tx_valid[h] ? !tx_eop[h] : open_at[h];
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !link_up) pin_open <= 1'b0;
    else pin_open <= open_at[LANES];
  end

  a_idle_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(link_up) |-> tx_valid == '0)
  else $error("TX half while the link was down");

  a_idle_reset :
  assert property (@(posedge clk) !rst_n ##1 !rst_n |-> tx_valid == '0 && tx_prefix_valid == '0)
  else $error("TX half out of reset");

  for (genvar h = 0; h < LANES; h++) begin : g_half
    a_pin_no_gap :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        open_at[h] |-> tx_valid[h] && !tx_sop[h])
    else $error("idle half or new sop inside a TLP on the TX pins (half %0d)", h);

    a_pin_sop_first :
    assert property (@(posedge clk) disable iff (!rst_n || !link_up)
        tx_valid[h] && !open_at[h] |-> tx_sop[h])
    else $error("TX pin half outside a TLP (half %0d)", h);

    a_nullify_at_eop :
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[h] && tx_nullify[h] |-> tx_eop[h])
    else $error("nullify off the last half (half %0d)", h);

    a_prefix_at_sop :
    assert property (@(posedge clk) disable iff (!rst_n) tx_prefix_valid[h] |-> tx_valid[h] && tx_sop[h])
    else $error("TX prefix off a first half (half %0d)", h);
  end

endmodule

bind nk_tx_frame_wide nk_tx_frame_wide_chk #(
    .LANES(LANES)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .link_up(link_up),
    .charge(tx.charge),
    .charge_data(tx.charge_data),
    .hdr_inf(hdr_inf),
    .data_inf(tx.data_inf),
    .hdr_count(hdr_count),
    .data_count(data_count),
    .data_in(data_in),
    .hdr_grant(hdr_grant),
    .restore_count(restore_count),
    .data_avail(tx.data_avail),
    .half_valid(tx.valid),
    .half_sop(tx.sop),
    .half_cr_type(tx.cr_type),
    .tx_valid(tx_valid),
    .tx_sop(tx_sop),
    .tx_eop(tx_eop),
    .tx_nullify(tx_nullify),
    .tx_prefix_valid(tx_prefix_valid)
);
